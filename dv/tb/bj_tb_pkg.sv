// Testbench frames, reference model and scoreboard

package bj_tb_pkg;
  import bj_pkg::*;

  typedef byte unsigned octets_t[$];

  // Wire rates in 1/1024 octet per cycle at 3.125 ns
  localparam int RATE_ONE = 1024;
  localparam int WIRE_OVERHEAD = 20;
  localparam int MCRC_OCTETS = 4;
  localparam int MIN_FRAGMENT = 60;
  localparam int MIN_TAIL = 64;
  localparam int ID_MAGIC = 8'hB1;
  localparam int ADM_POOL_MARGIN_CELLS = 64;

  // Register map
  localparam int REG_ID = 16'h0000;
  localparam int REG_VERSION = 16'h0004;
  localparam int REG_STATUS = 16'h0008;
  localparam int REG_IRQ_STATUS = 16'h000C;
  localparam int REG_IRQ_ENABLE = 16'h0010;
  localparam int REG_ADM_RESERVE_EXP = 16'h0020;
  localparam int REG_ADM_RESERVE_PRE = 16'h0024;
  localparam int REG_ADM_HEADROOM = 16'h0038;
  localparam int REG_DESC_RESERVE = 16'h0018;
  localparam int REG_FREE_CELLS = 16'h0028;
  localparam int REG_FREE_DESC = 16'h002C;
  localparam int REG_CT_LATE_COUNT = 16'h003C;
  localparam int REG_CLASS_THRESHOLD = 16'h0040;
  localparam int REG_QUEUE_CELL_THRESHOLD = 16'h0060;
  localparam int REG_QUEUE_FRAME_THRESHOLD = 16'h0080;
  localparam int REG_CTX_USED = 16'h00A0;
  localparam int REG_COMMIT_COUNT = 16'h0100;
  localparam int REG_TIME_CTRL = 16'h0200;
  localparam int REG_TIME_INCR = 16'h0204;
  localparam int REG_TIME_CAP_FRAC = 16'h0208;
  localparam int REG_TIME_CAP_NS = 16'h020C;
  localparam int REG_TIME_CAP_SEC_LO = 16'h0210;
  localparam int REG_TIME_CAP_SEC_HI = 16'h0214;
  localparam int REG_TIME_SET_FRAC = 16'h0218;
  localparam int REG_TIME_SET_NS = 16'h021C;
  localparam int REG_TIME_SET_SEC_LO = 16'h0220;
  localparam int REG_TIME_SET_SEC_HI = 16'h0224;
  localparam int REG_TIME_STEP_NS = 16'h0228;
  localparam int REG_TIME_STEP_SEC_LO = 16'h022C;
  localparam int REG_TIME_STEP_SEC_HI = 16'h0230;
  localparam int REG_AGE_PERIOD = 16'h0030;
  localparam int REG_TBL_CMD = 16'h0300;
  localparam int REG_TBL_INDEX = 16'h0304;
  localparam int REG_TBL_WDATA = 16'h0340;
  localparam int REG_TBL_RDATA = 16'h0360;
  localparam int REG_PORT_BASE = 16'h1000;
  localparam int PORT_STRIDE = 16'h0100;
  localparam int PREG_CTRL = 8'h00;
  localparam int PCTRL_LEARN_BIT = 10;
  localparam int PREG_PREEMPT = 8'h04;
  localparam int PREG_PRIO_MAP = 8'h08;
  localparam int PREG_VLAN = 8'h0C;
  localparam int PREG_ADM_THRESHOLD = 8'h10;
  localparam int PREG_CLASS_USED = 8'h20;
  localparam int PREG_QUEUE_FRAMES = 8'h40;
  localparam int PREG_TAIL_DROP = 8'h60;
  localparam int PREG_RX_FRAMES = 8'h80;
  localparam int PREG_TX_FRAMES = 8'h88;
  localparam int PREG_RX_DROP = 8'h90;
  localparam int PREG_RX_ERR = 8'hA0;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef enum int {
    REG_UNMAPPED,
    REG_RO_CONST,
    REG_RO_DYN,
    REG_RW,
    REG_W1C,
    REG_WO
  } reg_kind_e;

  // Receive drop and error indices, in register order
  localparam int DROP_IDX_ADMISSION = 0;
  localparam int DROP_IDX_COMMIT_FULL = 1;
  localparam int DROP_IDX_PORT_DOWN = 2;
  localparam int DROP_IDX_SHORT = 3;
  localparam int ERR_IDX_TUSER = 0;
  localparam int ERR_IDX_FCS = 1;
  localparam int ERR_IDX_RUNT = 2;
  localparam int ERR_IDX_OVERSIZE = 3;
  localparam int ERR_IDX_TRUNC = 4;

  // Shared run state
  longint cycle;
  string test_name;
  int checks;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) $fatal(1, "FAIL %s at cycle %0d: %s", test_name, cycle, what);
  endfunction

  // Random numbers
  int unsigned rnd_state = 32'h1234_5678;

  function automatic void rnd_seed(int unsigned seed);
    rnd_state = seed ^ 32'h9E37_79B9;
    if (rnd_state == 0) rnd_state = 1;
  endfunction

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  function automatic int rate_of(int speed);
    case (speed)
      0: return 400;
      1: return 1000;
      2: return 4000;
      default: return 10000;
    endcase
  endfunction

  // CRC-32 of Ethernet, table driven
  logic [31:0] crc_table[256];
  bit crc_table_ready;

  function automatic void crc_table_fill();
    for (int i = 0; i < 256; i++) begin
      logic [31:0] c;
      c = 32'(i);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
      crc_table[i] = c;
    end
    crc_table_ready = 1;
  endfunction

  function automatic logic [31:0] crc_of(octets_t data, int count);
    logic [31:0] c;
    if (!crc_table_ready) crc_table_fill();
    c = '1;
    for (int i = 0; i < count; i++) c = crc_table[(c[7:0]^data[i])] ^ (c >> 8);
    return ~c;
  endfunction

  function automatic octets_t with_fcs(octets_t body);
    logic [31:0] c;
    octets_t frame;
    frame = body;
    c = crc_of(body, body.size());
    for (int i = 0; i < 4; i++) frame.push_back(c[8*i+:8]);
    return frame;
  endfunction

  function automatic bit fcs_ok(octets_t frame);
    logic [31:0] c;
    int n;
    n = frame.size();
    if (n < 5) return 0;
    c = crc_of(frame, n - 4);
    return frame[n-4] == c[7:0] && frame[n-3] == c[15:8] && frame[n-2] == c[23:16] &&
        frame[n-1] == c[31:24];
  endfunction

  // Last four octets the complement of the FCS of the octets before them
  function automatic bit fcs_stomped(octets_t frame);
    logic [31:0] c;
    int n;
    n = frame.size();
    if (n < 5) return 0;
    c = ~crc_of(frame, n - 4);
    return frame[n-4] == c[7:0] && frame[n-3] == c[15:8] && frame[n-2] == c[23:16] &&
        frame[n-1] == c[31:24];
  endfunction

  function automatic octets_t strip_fcs(octets_t frame);
    octets_t body;
    body = frame;
    repeat (4) void'(body.pop_back());
    return body;
  endfunction

  function automatic bit is_tagged(octets_t d);
    return d.size() >= 16 && d[12] == 8'h81 && d[13] == 8'h00;
  endfunction

  function automatic int payload_offset(octets_t d);
    return is_tagged(d) ? 18 : 14;
  endfunction

  // Frame id, four octets at the start of the payload
  function automatic int read_id(octets_t d);
    int off;
    off = payload_offset(d);
    if (d.size() < off + 4) return -1;
    if (d[off] != ID_MAGIC) return -1;
    return {8'h00, d[off+1], d[off+2], d[off+3]};
  endfunction

  function automatic octets_t mac_octets(logic [47:0] mac);
    octets_t o;
    for (int i = 5; i >= 0; i--) o.push_back(mac[8*i+:8]);
    return o;
  endfunction

  function automatic logic [47:0] station_mac(int port);
    return 48'h0200_0000_0000 | 48'(port);
  endfunction

  class bj_template;
    octets_t data;
    bit tuser;
    bit good;
  endclass

  class bj_frame;
    octets_t data;
    int id;
    int port;
    int side;
    int ctx;
    bit tuser;
    bj_host_rx_sb_t sb;
    longint not_before;
    longint t_first;
    bit is_tail;
    bit accepted;
    // Cycles the host source waits between the first and second beat
    int first_gap;

    function new();
      id = -1;
      sb = '0;
      t_first = -1;
    endfunction
  endclass

  // Template to frame with addresses, VID and id set, FCS kept good or bad
  function automatic bj_frame make_frame(bj_template t, logic [47:0] da, logic [47:0] sa, int vid,
                                         int id);
    bj_frame f;
    octets_t body;
    octets_t a;
    octets_t s;
    int off;
    f = new();
    body = strip_fcs(t.data);
    a = mac_octets(da);
    s = mac_octets(sa);
    for (int i = 0; i < 6 && i < body.size(); i++) body[i] = a[i];
    for (int i = 0; i < 6 && i + 6 < body.size(); i++) body[6+i] = s[i];
    if (is_tagged(body) && vid > 0 && {body[14][3:0], body[15]} != 0) begin
      body[14] = {body[14][7:4], 4'(vid >> 8)};
      body[15] = 8'(vid);
    end
    off = payload_offset(body);
    if (id >= 0 && body.size() >= off + 4) begin
      body[off]   = ID_MAGIC;
      body[off+1] = 8'(id >> 16);
      body[off+2] = 8'(id >> 8);
      body[off+3] = 8'(id);
    end
    f.data = with_fcs(body);
    if (!t.good) f.data[f.data.size()-1] ^= 8'h5A;
    f.tuser = t.tuser;
    f.id = id;
    return f;
  endfunction

  // Template store, filled from the scapy case files
  class bj_case_file;
    bj_template items[$];
  endclass

  bj_case_file cases[string];

  function automatic bj_case_file load_cases(string dir, string name);
    int fd;
    int count;
    int tuser;
    int good;
    int value;
    string line;
    bj_case_file cf;
    if (cases.exists(name)) return cases[name];
    cf = new();
    fd = $fopen({dir, "/", name, ".txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open case file %s/%s.txt", dir, name);
    void'($fgets(line, fd));
    while (!$feof(
        fd
    )) begin
      bj_template t;
      if ($fscanf(fd, "%d %d %d", count, tuser, good) != 3) break;
      t = new();
      t.tuser = tuser[0];
      t.good = good[0];
      for (int i = 0; i < count; i++) begin
        void'($fscanf(fd, "%h", value));
        t.data.push_back(8'(value));
      end
      cf.items.push_back(t);
    end
    $fclose(fd);
    if (cf.items.size() == 0) $fatal(1, "case file %s is empty", name);
    cases[name] = cf;
    return cf;
  endfunction

  // Time of day arithmetic in nanoseconds times 65536
  localparam longint NSF_PER_SEC = 64'd1_000_000_000 * 64'd65536;

  class bj_time_value;
    longint sec;
    longint nsf;

    function void normalize();
      while (nsf >= NSF_PER_SEC) begin
        nsf -= NSF_PER_SEC;
        sec++;
      end
      while (nsf < 0) begin
        nsf += NSF_PER_SEC;
        sec--;
      end
      sec &= 64'hFFFF_FFFF_FFFF;
    endfunction

    function bj_time_value copy();
      bj_time_value t;
      t = new();
      t.sec = sec;
      t.nsf = nsf;
      return t;
    endfunction

    function logic [31:0] ns();
      return 32'(nsf >> 16);
    endfunction

    function logic [15:0] frac();
      return 16'(nsf);
    endfunction
  endclass

  class bj_time_model;
    bit known;
    longint base_cycle;
    bj_time_value base;
    longint incr;

    function new();
      base = new();
      incr = 64'h32000;
    endfunction

    function bj_time_value at(longint c);
      bj_time_value t;
      t = base.copy();
      t.nsf += (c - base_cycle) * incr;
      t.normalize();
      return t;
    endfunction

    // Handshake at cycle w, value shown at w + 3
    function void set(longint w, longint sec, longint ns, longint frac);
      base.sec = sec;
      base.nsf = (ns << 16) | frac;
      base_cycle = w + 3;
      known = 1;
    endfunction

    function void step(longint w, bit neg, longint sec, longint ns);
      bj_time_value t;
      t = at(w + 2);
      t.nsf += incr;
      if (neg) begin
        t.nsf -= ns << 16;
        t.sec -= sec;
      end else begin
        t.nsf += ns << 16;
        t.sec += sec;
      end
      t.normalize();
      base = t;
      base_cycle = w + 3;
    endfunction
  endclass

  // Cut-through prediction of a frame, from bj_tb_ct_model.svh
  localparam int CT_STORED = 0;
  localparam int CT_CUT = 1;
  localparam int CT_EITHER = 2;
  typedef class bj_ct_frame;
  typedef class bj_ct_model;
  bj_ct_model ct;

  class bj_expect;
    int id;
    int egress;
    int ctx;
    int tclass;
    int side;
    bit check_side;
    octets_t data;
    bit has_sb;
    bj_host_tx_sb_t sb;
    bit check_ts;
    int order_key;
    // A copy the model cannot decide, such as a meter near its limit
    bit optional;
    // Cut-through prediction, and a copy that must leave with tuser and a bad FCS
    bj_ct_frame ct;
    bit stomp;
  endclass

  class bj_expect_list;
    bj_expect items[$];
  endclass

  `include "bj_tb_stats_model.svh"

  class bj_scoreboard;
    bj_expect_list lists[int];
    bj_expect by_key[longint];
    int predicted_copies[int];
    int delivered_copies[int];
    bit allow_loss;
    bj_expect late[longint];
    int order_errors;
    int late_arrivals;
    int outstanding;
    int outstanding_optional;
    int optional_missed;
    int delivered;
    int skipped;
    int flushed;
    int tx_frames[NUM_PORTS][NUM_SIDES];
    // Copies that left, by id and egress
    bit left_at[longint];

    function void add(bj_expect e);
      longint key;
      key = longint'(e.id) * 16 + e.egress;
      if (by_key.exists(key)) $fatal(1, "testbench reused frame id %0d", e.id);
      e.order_key = e.egress * 1000 + e.ctx * 10 + e.tclass;
      if (!lists.exists(e.order_key)) lists[e.order_key] = new();
      lists[e.order_key].items.push_back(e);
      by_key[key] = e;
      outstanding++;
      if (e.optional) outstanding_optional++;
      if (!predicted_copies.exists(e.id)) predicted_copies[e.id] = 0;
      predicted_copies[e.id]++;
    endfunction

    function void remove_key(bj_expect e);
      by_key.delete(longint'(e.id) * 16 + e.egress);
      outstanding--;
      if (e.optional) outstanding_optional--;
    endfunction

    function void on_frame(int egress, int side, octets_t d, bit tuser, bit has_sb,
                           bj_host_tx_sb_t sb_seen);
      int id;
      longint key;
      bj_expect e;
      bj_expect_list l;
      int pos;
      bit skipped_hard;
      bit stomped;
      id = read_id(d);
      key = longint'(id) * 16 + egress;
      stomped = id >= 0 && by_key.exists(key) && by_key[key].stomp;
      if (stomped) begin
        check(tuser, $sformatf("egress %0d side %0d stomped frame id %0d without tuser", egress,
                               side, id));
        check(fcs_stomped(d), $sformatf(
              "egress %0d side %0d stomped frame id %0d does not end in the complement of its FCS",
              egress, side, id));
      end else begin
        check(!tuser, $sformatf("egress %0d side %0d frame with tuser set", egress, side));
        check(d.size() >= MIN_FRAME_OCTETS, $sformatf(
              "egress %0d side %0d frame of %0d octets", egress, side, d.size()));
        check(fcs_ok(d), $sformatf(
              "egress %0d side %0d frame with bad FCS (%0d octets, id %0d)",
              egress,
              side,
              d.size(),
              read_id(
                  d
              )
              ));
      end
      check(id >= 0, $sformatf("egress %0d: frame without a testbench id", egress));
      if (!by_key.exists(key) && late.exists(key)) begin
        late_arrivals++;
        if (late_arrivals <= 5)
          $display(
              "FAIL %s at cycle %0d: egress %0d frame id %0d arrived after a younger frame",
              test_name,
              cycle,
              egress,
              id
          );
        late.delete(key);
        return;
      end
      check(by_key.exists(key), $sformatf(
            "egress %0d side %0d: frame id %0d not expected there (extra or duplicate copy)",
            egress,
            side,
            id
            ));
      e = by_key[key];
      if (d.size() != e.data.size())
        $fatal(
            1,
            "FAIL %s: egress %0d frame id %0d has %0d octets, expected %0d",
            test_name,
            egress,
            id,
            d.size(),
            e.data.size()
        );
      foreach (d[i])
      if (d[i] != e.data[i] && !(stomped && i >= d.size() - MCRC_OCTETS))
        $fatal(
            1,
            "FAIL %s: egress %0d frame id %0d octet %0d is %02x, expected %02x",
            test_name,
            egress,
            id,
            i,
            d[i],
            e.data[i]
        );
      checks++;
      if (e.check_side)
        check(side == e.side, $sformatf(
              "egress %0d frame id %0d on side %0d, expected %0d", egress, id, side, e.side));
      if (e.has_sb) begin
        check(has_sb, "management frame without sideband");
        check(
            sb_seen.port == e.sb.port && sb_seen.tclass == e.sb.tclass &&
              sb_seen.reason == e.sb.reason,
            $sformatf(
            "host sideband of id %0d: port %0d class %0d reason %0d, expected %0d %0d %0d",
            id,
            sb_seen.port,
            sb_seen.tclass,
            sb_seen.reason,
            e.sb.port,
            e.sb.tclass,
            e.sb.reason
            ));
        if (e.check_ts)
          check(sb_seen.ts == e.sb.ts, $sformatf(
                "host timestamp of id %0d: %0d s %0d ns, expected %0d s %0d ns",
                id,
                sb_seen.ts[79:32],
                sb_seen.ts[31:0],
                e.sb.ts[79:32],
                e.sb.ts[31:0]
                ));
      end

      // Order within class and receive context
      l   = lists[e.order_key];
      pos = -1;
      foreach (l.items[i]) begin
        if (l.items[i] == e) begin
          pos = i;
          break;
        end
      end
      // An overtaken frame is kept aside so a late arrival can be told from a loss
      skipped_hard = 0;
      for (int i = 0; i < pos; i++) begin
        if (l.items[i].optional) optional_missed++;
        else skipped_hard = 1;
      end
      if (skipped_hard && !allow_loss) begin
        order_errors++;
        if (order_errors <= 5)
          $display(
              "FAIL %s at cycle %0d: egress %0d frame id %0d overtook id %0d of its class and context",
              test_name,
              cycle,
              egress,
              id,
              l.items[0].id
          );
      end
      for (int i = 0; i < pos; i++) begin
        if (!allow_loss && !l.items[0].optional)
          late[longint'(l.items[0].id)*16+l.items[0].egress] = l.items[0];
        if (!l.items[0].optional) skipped++;
        remove_key(l.items[0]);
        void'(l.items.pop_front());
      end
      void'(l.items.pop_front());
      remove_key(e);
      if (ct != null) ct.copy_left(e, egress, side);
      delivered++;
      tx_frames[egress][side]++;
      stats.tx_frame(egress, (egress == MGMT_PORT) ? e.side : side, d, e.tclass);
      if (!delivered_copies.exists(id)) delivered_copies[id] = 0;
      delivered_copies[id]++;
      left_at[key] = 1;
    endfunction

    // Reset drops every frame in the switch
    function void flush();
      foreach (lists[k]) begin
        flushed += lists[k].items.size();
        lists[k].items.delete();
      end
      by_key.delete();
      outstanding = 0;
      predicted_copies.delete();
      delivered_copies.delete();
      left_at.delete();
      foreach (tx_frames[p, s]) tx_frames[p][s] = 0;
    endfunction

    function void final_check();
      if (order_errors != 0)
        $fatal(
            1,
            "FAIL %s: %0d order violations, %0d overtaken frames arrived late, %0d never",
            test_name,
            order_errors,
            late_arrivals,
            late.num()
        );
      foreach (lists[k]) begin
        if (lists[k].items.size() != 0 && !allow_loss)
          $fatal(
              1,
              "FAIL %s: frame id %0d never left egress %0d (%0d missing in its queue)",
              test_name,
              lists[k].items[0].id,
              lists[k].items[0].egress,
              lists[k].items.size()
          );
      end
      checks++;
    endfunction

    // Optional copies still waiting are taken as not sent
    function void drop_optional();
      foreach (lists[k]) begin
        bj_expect kept[$];
        foreach (lists[k].items[i]) begin
          if (lists[k].items[i].optional) begin
            optional_missed++;
            remove_key(lists[k].items[i]);
          end else begin
            kept.push_back(lists[k].items[i]);
          end
        end
        lists[k].items = kept;
      end
    endfunction

    // Copies that never left, for the relaxed tests
    function int missing_copies();
      int n;
      n = skipped;
      foreach (lists[k]) n += lists[k].items.size();
      return n;
    endfunction

    function int frames_without_copy();
      int n;
      foreach (predicted_copies[id]) if (!delivered_copies.exists(id)) n++;
      return n;
    endfunction
  endclass

  // Decisions the coverage build samples; its own observer replaces this one
  class bj_observer;
    virtual function void frame_decided(bj_frame f, int tclass, logic [8:0] dest, int filter,
                                        int err, bj_ct_frame fr);
    endfunction

    virtual function void copy_predicted(bj_expect e, octets_t received, bit kept);
    endfunction

    virtual function void copy_left(bj_expect e, int egress, int side);
    endfunction
  endclass

  bj_observer observer;

  // Reference model of the switch
  class bj_ref_model;
    `include "bj_tb_learn_model.svh"
    `include "bj_tb_psfp_model.svh"
    `include "bj_tb_regs_model.svh"

    bj_scoreboard sb;
    bj_time_model tm;

    // Captured value of the last CAPTURE, when known
    bit cap_known;
    bj_time_value cap_value;

    // Register state
    logic [31:0] regs[int];
    logic [29:0] vlan_tbl[int];
    logic [8:0] mcast_tbl[int];
    logic [70:0] fdb_entry[int];
    bit fdb_valid[int];
    logic [255:0] tbl_rdata;
    bit tbl_err;
    bit check_side;
    bit ts_check;

    // Counters
    int unsigned rx_frames[NUM_PORTS][NUM_SIDES];
    int unsigned rx_drop[NUM_PORTS][4];
    int unsigned rx_err[NUM_PORTS][5];
    int unsigned commit[NUM_DROP_CAUSES];
    int accepted_first_beats[NUM_PORTS];

    function new(bj_scoreboard s);
      sb = s;
      tm = new();
      check_side = 1;
      reset();
    endfunction

    function void reset();
      regs.delete();
      regs[REG_IRQ_STATUS] = 0;
      regs[REG_IRQ_ENABLE] = 0;
      regs[REG_ADM_RESERVE_EXP] = NUM_CELLS / 128;
      regs[REG_ADM_RESERVE_PRE] = NUM_CELLS / 128;
      regs[REG_ADM_HEADROOM] = NUM_CELLS * 27 / 1024;
      regs[REG_DESC_RESERVE] = NUM_DESC / 32;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        regs[REG_CLASS_THRESHOLD+4*c] = NUM_CELLS;
        regs[REG_QUEUE_CELL_THRESHOLD+4*c] = NUM_CELLS;
        regs[REG_QUEUE_FRAME_THRESHOLD+4*c] = NUM_CELLS;
      end
      regs[REG_TIME_INCR] = 32'h0003_2000;
      for (int a = REG_TIME_SET_FRAC; a <= REG_TIME_STEP_SEC_HI; a += 4) regs[a] = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        int base;
        base = REG_PORT_BASE + PORT_STRIDE * p;
        regs[base+PREG_CTRL] = (p < NUM_FAST_PORTS) ? 32'h6 : 32'h4;
        regs[base+PREG_PREEMPT] = 0;
        regs[base+PREG_PRIO_MAP] = 32'h00FA_C688;
        regs[base+PREG_VLAN] = 32'h1;
        regs[base+PREG_ADM_THRESHOLD] = NUM_CELLS;
      end
      vlan_tbl.delete();
      mcast_tbl.delete();
      fdb_entry.delete();
      fdb_valid.delete();
      tm = new();
      cap_value = null;
      cap_known = 0;
      foreach (rx_frames[p, s]) rx_frames[p][s] = 0;
      foreach (rx_drop[p, i]) rx_drop[p][i] = 0;
      foreach (rx_err[p, i]) rx_err[p][i] = 0;
      foreach (commit[i]) commit[i] = 0;
      foreach (accepted_first_beats[p]) accepted_first_beats[p] = 0;
      learn_reset();
      psfp_reset();
      stats = new();
      if (ct != null) ct.reset();
    endfunction

    // Register map description: kind, writable mask and reset value
    function reg_kind_e reg_info(int addr, output logic [31:0] mask, output logic [31:0] rst);
      mask = '1;
      rst  = 0;
      if (addr[1:0] != 0) return REG_UNMAPPED;
      begin
        reg_kind_e kind;
        if (area_reg_info(addr, mask, rst, kind)) return kind;
      end
      if (addr >= REG_PORT_BASE && addr < REG_PORT_BASE + PORT_STRIDE * NUM_PORTS) begin
        int p;
        int off;
        p   = (addr - REG_PORT_BASE) / PORT_STRIDE;
        off = (addr - REG_PORT_BASE) % PORT_STRIDE;
        case (off)
          PREG_CTRL: begin
            mask = 32'h13F;
            rst  = (p < NUM_FAST_PORTS) ? 32'h6 : 32'h4;
            return REG_RW;
          end
          PREG_PREEMPT: begin
            mask = 32'hFF;
            return REG_RW;
          end
          PREG_PRIO_MAP: begin
            mask = 32'hFF_FFFF;
            rst  = 32'h00FA_C688;
            return REG_RW;
          end
          PREG_VLAN: begin
            mask = 32'h7FFF;
            rst  = 1;
            return REG_RW;
          end
          PREG_ADM_THRESHOLD: begin
            mask = 32'h7FFF;
            rst  = NUM_CELLS;
            return REG_RW;
          end
          default: ;
        endcase
        if (off >= PREG_CLASS_USED && off < PREG_CLASS_USED + 32) return REG_RO_DYN;
        if (off >= PREG_QUEUE_FRAMES && off < PREG_QUEUE_FRAMES + 32) return REG_RO_DYN;
        if (off >= PREG_TAIL_DROP && off < PREG_TAIL_DROP + 32) return REG_RO_CONST;
        if (off >= PREG_RX_FRAMES && off <= PREG_RX_ERR + 16) return REG_RO_CONST;
        return REG_UNMAPPED;
      end
      case (addr)
        REG_ID: begin
          rst = 32'h424A_5453;
          return REG_RO_CONST;
        end
        REG_VERSION: begin
          rst = 32'h0001_0000;
          return REG_RO_CONST;
        end
        REG_STATUS, REG_FREE_CELLS, REG_FREE_DESC: return REG_RO_DYN;
        REG_IRQ_STATUS: begin
          mask = 3;
          return REG_W1C;
        end
        REG_IRQ_ENABLE: begin
          mask = 3;
          return REG_RW;
        end
        REG_AGE_PERIOD: return REG_RW;
        REG_ADM_RESERVE_EXP, REG_ADM_RESERVE_PRE: begin
          mask = 32'h7FFF;
          rst  = NUM_CELLS / 128;
          return REG_RW;
        end
        REG_ADM_HEADROOM: begin
          mask = 32'h7FFF;
          rst  = NUM_CELLS * 27 / 1024;
          return REG_RW;
        end
        REG_DESC_RESERVE: begin
          mask = 32'h7FFF;
          rst  = NUM_DESC / 32;
          return REG_RW;
        end
        REG_TIME_CTRL: begin
          mask = 7;
          return REG_WO;
        end
        REG_TIME_INCR: begin
          mask = 32'hFF_FFFF;
          rst  = 32'h0003_2000;
          return REG_RW;
        end
        REG_TIME_CAP_FRAC, REG_TIME_CAP_NS, REG_TIME_CAP_SEC_LO, REG_TIME_CAP_SEC_HI:
        return REG_RO_CONST;
        REG_TIME_SET_FRAC: begin
          mask = 32'hFFFF;
          return REG_RW;
        end
        REG_TIME_SET_NS, REG_TIME_SET_SEC_LO, REG_TIME_STEP_NS, REG_TIME_STEP_SEC_LO: return REG_RW;
        REG_TIME_SET_SEC_HI: begin
          mask = 32'hFFFF;
          return REG_RW;
        end
        REG_TIME_STEP_SEC_HI: begin
          mask = 32'h8000_FFFF;
          return REG_RW;
        end
        REG_TBL_CMD: begin
          mask = 32'h37;
          return REG_RW;
        end
        REG_TBL_INDEX: begin
          mask = 32'hFFFF;
          return REG_RW;
        end
        REG_TBL_WDATA, REG_TBL_WDATA + 4, REG_TBL_WDATA + 8: return REG_RW;
        REG_TBL_RDATA, REG_TBL_RDATA + 4, REG_TBL_RDATA + 8: return REG_RO_DYN;
        default: ;
      endcase
      if (addr >= REG_CLASS_THRESHOLD && addr < REG_CTX_USED) begin
        mask = 32'h7FFF;
        rst  = NUM_CELLS;
        return REG_RW;
      end
      if (addr >= REG_CTX_USED && addr < REG_CTX_USED + 4 * NUM_STREAMS) return REG_RO_DYN;
      if (addr >= REG_COMMIT_COUNT && addr < REG_COMMIT_COUNT + 4 * NUM_DROP_CAUSES)
        return REG_RO_CONST;
      return REG_UNMAPPED;
    endfunction

    function logic [31:0] port_reg(int p, int off);
      return regs[REG_PORT_BASE+PORT_STRIDE*p+off];
    endfunction

    function bit port_enabled(int p);
      return port_reg(p, PREG_CTRL) & 1;
    endfunction

    function int port_speed(int p);
      return (port_reg(p, PREG_CTRL) >> 1) & 3;
    endfunction

    function bit class_preempt(int p, int c);
      return port_reg(p, PREG_PREEMPT) >> c & 1;
    endfunction

    // Expected response of a write, and its effect on the model
    function logic [1:0] write(int addr, logic [31:0] data, logic [3:0] strb, longint hs_cycle);
      reg_kind_e kind;
      logic [31:0] mask;
      logic [31:0] rst;
      logic [31:0] bytes;
      logic [31:0] merged;
      kind = reg_info(addr, mask, rst);
      for (int i = 0; i < 4; i++) bytes[8*i+:8] = {8{strb[i]}};
      case (kind)
        REG_RW: begin
          merged = (regs.exists(addr) ? regs[addr] : 0) & ~bytes | data & bytes;
          if ((addr == REG_TIME_SET_NS || addr == REG_TIME_STEP_NS) && merged >= NS_PER_SEC)
            return RESP_SLVERR;
          if (addr >= REG_PORT_BASE && (addr - REG_PORT_BASE) % PORT_STRIDE == PREG_CTRL &&
              (addr - REG_PORT_BASE) / PORT_STRIDE >= NUM_FAST_PORTS && merged[2:1] == 2'd3)
            return RESP_SLVERR;
          if (addr == REG_AGE_PERIOD) age_period_written();
          regs[addr] = merged & mask;
          if (addr == REG_TBL_CMD) table_command();
          if (addr == REG_TIME_INCR) begin
            tm.known = 0;
            tm.incr  = {merged[23:16], merged[15:0]};
          end
          return RESP_OKAY;
        end
        REG_W1C: begin
          regs[addr] &= ~(data & bytes);
          return RESP_OKAY;
        end
        REG_WO: begin
          if (addr == REG_TIME_CTRL && strb[0]) time_control(data[2:0], hs_cycle);
          if (addr == REG_STATS_CLEAR && strb[0]) stats_clear(data[5:0]);
          return RESP_OKAY;
        end
        default: return RESP_SLVERR;
      endcase
    endfunction

    function void time_control(logic [2:0] ctl, longint w);
      if (ctl[0]) begin
        cap_known = tm.known;
        cap_value = tm.at(w + 2);
      end
      if (ctl[1]) begin
        tm.set(w, {regs[REG_TIME_SET_SEC_HI][15:0], regs[REG_TIME_SET_SEC_LO]},
               regs[REG_TIME_SET_NS], regs[REG_TIME_SET_FRAC][15:0]);
      end else if (ctl[2]) begin
        tm.step(w, regs[REG_TIME_STEP_SEC_HI][31], {
                regs[REG_TIME_STEP_SEC_HI][15:0], regs[REG_TIME_STEP_SEC_LO]},
                regs[REG_TIME_STEP_NS]);
      end
    endfunction

    // Expected read value; known is 0 where the value depends on traffic
    function logic [1:0] read(int addr, output logic [31:0] data, output bit known);
      reg_kind_e kind;
      logic [31:0] mask;
      logic [31:0] rst;
      kind  = reg_info(addr, mask, rst);
      known = 1;
      data  = 0;
      case (kind)
        REG_UNMAPPED: return RESP_SLVERR;
        REG_RW, REG_W1C: begin
          data = regs.exists(addr) ? regs[addr] : rst;
          // Table registers have no stated reset value
          if (addr >= REG_TBL_CMD && addr < REG_TBL_RDATA && !regs.exists(addr)) known = 0;
          if (addr == REG_TBL_CMD) data |= 32'(tbl_err) << 9;
        end
        REG_WO: data = 0;
        REG_RO_CONST: if (!area_ro_value(addr, data, known)) data = ro_value(addr, known);
        default: known = 0;
      endcase
      return RESP_OKAY;
    endfunction

    function logic [31:0] ro_value(int addr, output bit known);
      known = 1;
      if (addr == REG_ID) return 32'h424A_5453;
      if (addr == REG_VERSION) return 32'h0001_0000;
      if (addr >= REG_TIME_CAP_FRAC && addr <= REG_TIME_CAP_SEC_HI) begin
        known = cap_known || cap_value == null;
        if (cap_value == null) return 0;
        case (addr)
          REG_TIME_CAP_FRAC: return cap_value.frac();
          REG_TIME_CAP_NS: return cap_value.ns();
          REG_TIME_CAP_SEC_LO: return cap_value.sec[31:0];
          default: return cap_value.sec[47:32];
        endcase
      end
      if (addr >= REG_COMMIT_COUNT && addr < REG_COMMIT_COUNT + 4 * NUM_DROP_CAUSES)
        return commit[(addr-REG_COMMIT_COUNT)/4];
      if (addr >= REG_PORT_BASE) begin
        int p;
        int off;
        p   = (addr - REG_PORT_BASE) / PORT_STRIDE;
        off = (addr - REG_PORT_BASE) % PORT_STRIDE;
        if (off >= PREG_TAIL_DROP && off < PREG_TAIL_DROP + 32) begin
          known = 0;
          return 0;
        end
        case (off)
          PREG_RX_FRAMES: return rx_frames[p][0];
          PREG_RX_FRAMES + 4: return rx_frames[p][1];
          PREG_TX_FRAMES: return sb.tx_frames[p][0];
          PREG_TX_FRAMES + 4: return sb.tx_frames[p][1];
          default: ;
        endcase
        if (off >= PREG_RX_DROP && off < PREG_RX_DROP + 16) return rx_drop[p][(off-PREG_RX_DROP)/4];
        if (off >= PREG_RX_ERR && off <= PREG_RX_ERR + 16) return rx_err[p][(off-PREG_RX_ERR)/4];
      end
      known = 0;
      return 0;
    endfunction

    // Tables
    function logic [FDB_SET_W-1:0] fdb_set(logic [47:0] mac, logic [11:0] fid);
      logic [10:0] h;
      h = mac[10:0] ^ mac[21:11] ^ mac[32:22] ^ mac[43:33] ^ {7'b0, mac[47:44]} ^ fid[10:0] ^
          {10'b0, fid[11]};
      return h[FDB_SET_W-1:0];
    endfunction

    function int fdb_find(logic [47:0] mac, logic [11:0] fid);
      int s;
      s = fdb_set(mac, fid);
      for (int w = 0; w < FDB_WAYS; w++)
      if (fdb_present(s * 4 + w, 0) && fdb_entry[s*4+w][47:0] == mac &&
          fdb_entry[s*4+w][59:48] == fid) begin
        void'(fdb_present(s * 4 + w));
        return s * 4 + w;
      end
      return -1;
    endfunction

    function void table_command();
      logic [31:0] cmd;
      logic [95:0] wdata;
      int index;
      cmd = regs[REG_TBL_CMD];
      wdata = {regs[REG_TBL_WDATA+8], regs[REG_TBL_WDATA+4], regs[REG_TBL_WDATA]};
      index = regs[REG_TBL_INDEX][15:0];
      tbl_err = 0;
      if (area_table_command(cmd, index)) begin
        irq_event(tbl_err ? 3 : 1);
        return;
      end
      case (cmd[2:0])
        3'd0: begin
          if (cmd[5:4] == 1) vlan_tbl[index[11:0]] = wdata[29:0];
          tbl_rdata = {66'b0, vlan_tbl.exists(index[11:0]) ? vlan_tbl[index[11:0]] : 30'b0};
        end
        3'd1: begin
          if (cmd[5:4] == 1) mcast_tbl[index[8:0]] = wdata[8:0];
          tbl_rdata = {87'b0, mcast_tbl.exists(index[8:0]) ? mcast_tbl[index[8:0]] : 9'b0};
        end
        default: begin
          int slot;
          int s;
          slot = fdb_find(wdata[47:0], wdata[59:48]);
          s = fdb_set(wdata[47:0], wdata[59:48]);
          case (cmd[5:4])
            2'd1: begin
              if (slot < 0) slot = fdb_free_way(s);
              if (slot < 0) tbl_err = 1;
              else begin
                fdb_entry[slot] = wdata[70:0];
                fdb_valid[slot] = 1;
                fdb_touch(slot);
              end
              tbl_rdata = '0;
            end
            2'd2: begin
              if (slot < 0) tbl_err = 1;
              else fdb_valid[slot] = 0;
              tbl_rdata = '0;
            end
            2'd3: tbl_rdata = 96'(fdb_flush(wdata));
            default: begin
              tbl_rdata = '0;
              if (slot >= 0) begin
                tbl_rdata[70:0] = fdb_entry[slot];
                tbl_rdata[71] = 1;
                tbl_rdata[73:72] = 2'(slot % 4);
                tbl_rdata[84:74] = 11'(slot / 4);
              end
            end
          endcase
        end
      endcase
      irq_event(tbl_err ? 3 : 1);
    endfunction

    // Receive side: called when a frame's first beat is accepted
    function void rx_accept(bj_frame f);
      int p;
      int side;
      int len;
      int err;
      p = f.port;
      len = f.data.size();
      f.accepted = 1;
      accepted_first_beats[p]++;
      if (p == MGMT_PORT) side = class_preempt(MGMT_PORT, f.sb.tclass);
      else side = f.side;
      f.ctx = 2 * p + side;
      if (ct != null) ct.frame_start(f);
      if (len <= KEEP_W) begin
        rx_drop[p][DROP_IDX_SHORT]++;
        stats.rx_drop(p, DROP_IDX_SHORT);
        irq_event(IRQ_RX_DROP);
        return;
      end
      if (!port_enabled(p)) begin
        rx_drop[p][DROP_IDX_PORT_DOWN]++;
        stats.rx_drop(p, DROP_IDX_PORT_DOWN);
        irq_event(IRQ_RX_DROP);
        return;
      end
      rx_frames[p][side]++;
      stats.rx_frame(p, side, f.data, len > MAX_FRAME_OCTETS);
      err = -1;
      if (f.tuser) err = ERR_IDX_TUSER;
      else if (len > MAX_FRAME_OCTETS) err = ERR_IDX_OVERSIZE;
      else if (len < MIN_FRAME_OCTETS) err = ERR_IDX_RUNT;
      else if (!fcs_ok(f.data)) err = ERR_IDX_FCS;
      if (err >= 0) begin
        rx_err[p][err]++;
        stats.rx_error(p, err);
        irq_event(IRQ_RX_ERR);
        psfp_errored(f);
        commit[DROP_RX_ERROR]++;
        if (ct != null && ct.ct_enabled(p) && side == SIDE_EXP) forward(f, err);
        return;
      end
      forward(f);
    endfunction

    // Admission of a frame from the shared pool. The fill pool is FREE_CELLS, which already
    // leaves out the cells held ahead, less the part of each reserve that its context's charged
    // and held cells don't cover. Admission by the emptiest bank sees eight times the free cells
    // of that bank, which no register shows, so this is its upper end, and a test that expects
    // no refusal must leave a slack per bank on top. adm_admit tells whether a frame at its
    // first beat on context ctx can be taken under the rule of the specification.
    function int adm_fill_pool(int free_cells, int charged[NUM_STREAMS], int held_ahead);
      int pool;
      pool = free_cells;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        int uncovered;
        uncovered = adm_reserve(s) - charged[s] - held_ahead;
        if (uncovered > 0) pool -= uncovered;
      end
      return pool;
    endfunction

    function int adm_reserve(int ctx);
      return int'((ctx % NUM_SIDES == SIDE_EXP) ? regs[REG_ADM_RESERVE_EXP] : regs[REG_ADM_RESERVE_PRE]);
    endfunction

    // Level the fill pool must pass to admit from the shared pool: the headroom and the 64
    // cells the pre-allocation keeps
    function int adm_fill_floor();
      return int'(regs[REG_ADM_HEADROOM]) + ADM_POOL_MARGIN_CELLS;
    endfunction

    function bit adm_admit(int ctx, int charged[NUM_STREAMS], int class_used, int tclass,
                           int free_cells, int held_ahead);
      int p;
      int port_used;
      int shared;
      p = ctx / NUM_SIDES;
      if (charged[ctx] < adm_reserve(ctx)) return 1;
      port_used = charged[NUM_SIDES*p] + charged[NUM_SIDES*p+1];
      shared = free_cells;
      for (int s = 0; s < NUM_STREAMS; s++)
        if (adm_reserve(s) > charged[s]) shared -= adm_reserve(s) - charged[s];
      return port_used < int'(port_reg(p, PREG_ADM_THRESHOLD)) &&
          class_used < int'(regs[REG_CLASS_THRESHOLD+4*tclass]) && shared > 0 &&
          adm_fill_pool(free_cells, charged, held_ahead) > adm_fill_floor();
    endfunction

    // Earliest enqueue of a stored frame after its last beat's handshake, by the steps of
    // the specification: last cell's grant 3, end record 1, context FIFO 1, policing 8,
    // verdict FIFO 1, frame register 1, queue manager's answer 1
    function int stored_enqueue_cycles();
      return 16;
    endfunction

    // With err set, only a stomped cut-through copy can come of the frame
    function void forward(bj_frame f, int err = -1);
      octets_t d;
      int p;
      int kind;
      int pcp;
      int vid;
      int cls;
      int reason;
      int entry;
      logic [8:0] dest;
      logic [29:0] vlan;
      logic [47:0] da;
      logic [47:0] sa;
      logic [11:0] fid;
      bit looked_up;
      int flt;
      bit keep_all;
      int ct_pred;
      bj_ct_frame ct_frame;
      bit stomp;
      d = f.data;
      p = f.port;
      for (int i = 0; i < 6; i++) da[47-8*i-:8] = d[i];
      for (int i = 0; i < 6; i++) sa[47-8*i-:8] = d[6+i];
      looked_up = 0;
      flt = -1;
      kind = 0;
      if (is_tagged(d)) kind = ({d[14][3:0], d[15]} == 0) ? 1 : 2;
      pcp = (kind != 0) ? d[14][7:5] : port_reg(p, PREG_VLAN) >> 12 & 7;
      cls = port_reg(p, PREG_PRIO_MAP) >> (3 * pcp) & 7;
      keep_all = 0;
      vid = 0;
      vlan = 0;
      if (p == MGMT_PORT && f.sb.directed) begin
        cls = f.sb.tclass;
        dest = {1'b0, f.sb.dest};
        reason = REASON_FORWARD;
        keep_all = 1;
      end else if (da[47:4] == 44'h0180_C200_000) begin
        dest = 9'h100;
        reason = REASON_TRAP;
        keep_all = 1;
      end else begin
        logic [31:0] ctrl;
        ctrl = port_reg(p, PREG_CTRL);
        vid  = (kind == 2) ? {d[14][3:0], d[15]} : port_reg(p, PREG_VLAN) & 12'hFFF;
        vlan = vlan_tbl.exists(vid) ? vlan_tbl[vid] : 0;
        flt = psfp_filter_of(f);
        if ((ctrl[5:4] == ACCEPT_TAGGED && kind != 2) ||
            (ctrl[5:4] == ACCEPT_UNTAGGED && kind == 2) || (ctrl[3] && !vlan[p])) begin
          if (err >= 0) return;
          if (flt >= 0) psfp_report(flt, PSFP_DROP_OTHER);
          commit[DROP_VLAN]++;
          return;
        end
        reason = REASON_FLOOD;
        dest   = vlan[8:0];
        fid = vlan[29:18];
        looked_up = 1;
        if (da != 48'hFFFF_FFFF_FFFF) begin
          entry = fdb_find(da, vlan[29:18]);
          if (entry >= 0) begin
            logic [70:0] e;
            fdb_touch(entry);
            e = fdb_entry[entry];
            reason = REASON_FORWARD;
            if (e[60]) dest = mcast_tbl.exists(e[69:61]) ? mcast_tbl[e[69:61]] : 0;
            else dest = 9'(1 << e[64:61]);
          end
        end
        dest &= vlan[8:0];
        dest[p] = 0;
      end
      // Traps reach port 8 whatever its enable
      for (int q = 0; q < NUM_PORTS; q++)
        if (!port_enabled(q) && reason != REASON_TRAP) dest[q] = 0;
      if (dest == 0) begin
        if (err >= 0) return;
        if (looked_up) learn_source(p, sa, fid, 0);
        if (flt >= 0) psfp_report(flt, PSFP_DROP_OTHER);
        commit[DROP_NO_DEST]++;
        return;
      end
      stomp = err >= 0;
      if (flt >= 0 && err < 0) begin
        bj_drop_e cause;
        cause = psfp_commit(flt, f, cls);
        if (cause != DROP_NONE) begin
          if (looked_up) learn_source(p, sa, fid, 0);
          commit[cause]++;
          if (cause != DROP_MAX_SDU || ct == null) return;
          stomp = 1;
        end
      end
      if (looked_up && !stomp) learn_source(p, sa, fid, 1);
      if (!stomp && (flt < 0 || !frame_loose)) commit[DROP_NONE]++;

      // Cut-through decision; a stomped copy exists only when the frame cut through, and a
      // frame that cut through counts as enqueued whatever its end
      ct_pred = CT_STORED;
      if (ct != null) begin
        ct_frame = ct.predict(f, cls, dest, flt >= 0 && psfp_ct_hold(flt), stomp);
        ct_frame.stomp_cause = (err >= 0) ? DROP_RX_ERROR : DROP_MAX_SDU;
        ct_pred  = ct_frame.pred;
      end
      if (observer != null) observer.frame_decided(f, cls, dest, flt, err, ct_frame);
      if (stomp && ct_pred == CT_STORED) return;
      if (stomp && ct_pred == CT_CUT) begin
        commit[(err >= 0) ? DROP_RX_ERROR : DROP_MAX_SDU]--;
        commit[DROP_NONE]++;
        ct_frame.counted_cut = 1;
      end
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (dest[q]) begin
          bj_expect e;
          e = new();
          e.id = f.id;
          e.egress = q;
          e.ctx = f.ctx;
          e.tclass = cls;
          e.side = class_preempt(q, cls);
          e.check_side = check_side && q != MGMT_PORT;
          e.optional = flt >= 0 && frame_loose || stomp && ct_pred == CT_EITHER;
          e.stomp = stomp;
          if (keep_all) e.data = d;
          else e.data = edit(d, kind, vlan[9+q], pcp, vid);
          if (flt >= 0 && !stomp && frame_yellow) e.data = mark_yellow(e.data);
          if (observer != null) observer.copy_predicted(e, d, keep_all);
          if (q == MGMT_PORT) begin
            bj_time_value t;
            e.has_sb = 1;
            e.sb.port = 4'(p);
            e.sb.tclass = 3'(cls);
            e.sb.reason = bj_reason_e'(reason);
            e.check_ts = ts_check && tm.known;
            if (e.check_ts) begin
              t = tm.at(f.t_first);
              e.sb.ts = {t.sec[47:0], t.ns()};
            end
          end
          if (ct != null) ct.add_copy(e, ct_frame);
          sb.add(e);
        end
      end
    endfunction

    function octets_t edit(octets_t d, int kind, bit untag, int pcp, int vid);
      octets_t body;
      if (kind == 0 && untag) return d;
      if (kind == 2 && !untag) return d;
      body = strip_fcs(d);
      if (kind == 0) begin
        body.insert(12, 8'h81);
        body.insert(13, 8'h00);
        body.insert(14, {3'(pcp), 1'b0, 4'(vid >> 8)});
        body.insert(15, 8'(vid));
      end else if (!untag) begin
        body[14] = {body[14][7:4], 4'(vid >> 8)};
        body[15] = 8'(vid);
      end else begin
        // A runt of 18 or 19 octets has part of its tag in its FCS octets, so the tag comes out
        // of the octets as received before the last four go. Runts reach egress only by cutting
        // through, and they are not padded.
        body = d;
        repeat (4) body.delete(12);
        repeat (4) void'(body.pop_back());
        if (d.size() >= MIN_FRAME_OCTETS) while (body.size() < PAD_OCTETS) body.push_back(8'h00);
      end
      return with_fcs(body);
    endfunction
  endclass

  // A frame in a MAC transmit FIFO
  class bj_tx_item;
    octets_t data;
    bit done;
    bit throttled;
    int sent;
    longint t_valid;
    longint t_wire;
    longint idle_before;
  endclass

  // AXI4-Lite commands
  class bj_axil_cmd;
    bit write;
    int addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [1:0] resp;
    bit done;
    longint t_issue;
    longint t_handshake;
    longint t_done;
  endclass

  bj_axil_cmd axil_write_q[$];
  bj_axil_cmd axil_read_q[$];

  // Stream queues and MAC settings, indexed by port and side
  bj_frame rx_pending[NUM_NET_PORTS][NUM_SIDES][$];
  bj_frame mgmt_pending[$];
  int wire_speed[NUM_NET_PORTS];
  bit rx_preempt_en[NUM_NET_PORTS];
  // A receive MAC that delivers at one beat per cycle, faster than its line rate
  bit rx_burst[NUM_NET_PORTS];
  bit preempt_active[NUM_NET_PORTS];
  int tx_backpressure_pct[NUM_PORTS];
  bit tx_stall[NUM_PORTS][NUM_SIDES];
  int rx_fifo_octets = 256;
  int rx_fifo_octets_fast = 512;
  bit tx_underrun_fatal = 1;
  longint tx_underruns;
  localparam int RX_WAIT_MAX = 50;
  int rx_tready_low_peak;
  int tx_fifo_octets = 128;
  // A transmit MAC that takes each beat only when its wire is about to need it
  bit tx_paced[NUM_NET_PORTS];
  bit rx_fifo_check = 1;
  int rx_fifo_peak;
  int rx_fifo_peak_fast;
  int rx_fifo_peak_speed[4];
  int rx_busy[NUM_PORTS];
  int rx_beats[NUM_NET_PORTS][NUM_SIDES];

  // Wire figures per egress
  bit measure;
  longint wire_busy[NUM_NET_PORTS];
  longint wire_idle[NUM_NET_PORTS];
  longint wire_frames[NUM_NET_PORTS];
  longint wire_underrun[NUM_NET_PORTS];
  longint wire_pre_octets[NUM_NET_PORTS];
  longint express_blocking_max;
  longint express_frames_on_wire;
  longint rx_wire_idle[NUM_NET_PORTS];
  longint rx_last_beat[int];
  bj_tx_item wire_starts[NUM_NET_PORTS][$];
  int cuts[NUM_NET_PORTS];
  int rx_cuts[NUM_NET_PORTS];

  // Express delay figures
  longint express_delay_max;
  longint express_delay_count;

  // Harness monitors
  longint release_cycle = -1;
  longint first_active_cycle = -1;
  bit init_done;
  logic [7:0] hold_history[NUM_NET_PORTS][256];
  bit hold_tracked[NUM_NET_PORTS];
  bit hold_value[NUM_NET_PORTS];
  bit tx_in_frame[NUM_NET_PORTS][NUM_SIDES];
  int hold_starts_checked;
  int one_tx_starts_checked;
  bit mgmt_busy;

  // Frames of a port taken aside for the test instead of the scoreboard, for runts too short
  // to carry an id
  class bj_tx_capture;
    octets_t data;
    bit tuser;
    int side;
    int beats;
    longint t_last;
  endclass

  bit tx_capture[NUM_NET_PORTS];
  bj_tx_capture tx_captured[NUM_NET_PORTS][$];

  // Cycle in which the first beat of each sent frame was offered, by id and egress
  longint tx_start_cycle[longint];

  // Last beat accepted at ingress by frame id, kept while record_rx_end is set
  bit record_rx_end;
  longint rx_end_cycle[int];

  // First cycle of exp_eligible_o, by port and the cycle its frame's first beat was offered
  longint exp_eligible_start[NUM_NET_PORTS][longint];

  bj_scoreboard sb;
  bj_ref_model model;

  `include "bj_tb_gate_model.svh"
  `include "bj_tb_ct_model.svh"

  function automatic void env_init();
    sb = new();
    model = new(sb);
    ct = new(model);
    ct.report_all = $test$plusargs("CT_REPORT");
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      wire_speed[p] = (p < NUM_FAST_PORTS) ? 3 : 2;
      rx_preempt_en[p] = 1;
      preempt_active[p] = 1;
    end
  endfunction

endpackage
