// Unit test of the time and gate engine: counter, port gate lists and stream gates

`timescale 1ns / 1ps

module tb_time_gate #(
    // Leaves out the counter run and adds the dense run (tb_gate_dense)
    parameter bit DENSE_ONLY = 1'b0
);
  import bj_pkg::*;

  localparam int NumCycles = 400_000;
  localparam int WatchdogCycles = 1_500_000;
  localparam longint NsPerSec = 64'd1_000_000_000;
  localparam longint SecMask = (64'd1 << SEC_W) - 1;
  localparam int NumLists = NUM_NET_PORTS + NUM_SGATES;
  localparam longint IncFrac = 64'd204800;
  localparam longint Lead = 64'd20000;
  localparam longint StepMargin = 64'd65536;
  localparam int StepBound = 10_500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bj_time_ctl_t ctl;
  bj_time_t time_out;
  bj_reg_req_t reg_req;
  bj_reg_rsp_t reg_rsp;
  logic tbl_valid;
  logic tbl_ready;
  bj_tbl_req_t tbl_req;
  logic tbl_rsp_valid;
  bj_tbl_rsp_t tbl_rsp;
  bj_port_gate_t [NUM_NET_PORTS-1:0] port_gate;
  bj_sgate_t [NUM_SGATES-1:0] sgate;
  bj_gate_evt_t evt;
  logic init_done;

  int checks = 0;
  int cycle = 0;

  // What the counter run has to reach
  int wraps = 0;
  int sets = 0;
  int steps_fwd_carry = 0;
  int steps_back_borrow = 0;
  int steps_fwd = 0;
  int steps_back = 0;
  int set_and_step = 0;
  int double_carry = 0;

  always #1.5625 clk = ~clk;

  bj_time_gate dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctl_i          (ctl),
      .time_o         (time_out),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .tbl_valid_i    (tbl_valid),
      .tbl_ready_o    (tbl_ready),
      .tbl_req_i      (tbl_req),
      .tbl_rsp_valid_o(tbl_rsp_valid),
      .tbl_rsp_o      (tbl_rsp),
      .port_gate_o    (port_gate),
      .sgate_o        (sgate),
      .evt_o          (evt),
      .init_done_o    (init_done)
  );

  // Counter reference model
  bit counter_check = 1'b0;
  longint model_sec;
  longint model_ns;
  longint model_frac;
  bj_time_ctl_t ctl_delay;
  task automatic model_step(input bj_time_ctl_t c);
    longint frac_total;
    longint ns_total;
    longint sec_total;
    if (c.set) begin
      model_sec  = longint'(c.set_value.sec);
      model_ns   = longint'(c.set_value.ns);
      model_frac = longint'(c.set_value.frac);
      sets++;
      if (c.step) set_and_step++;
      return;
    end
    frac_total = model_frac + longint'(c.incr_frac);
    ns_total   = model_ns + longint'(c.incr_ns) + frac_total / 65536;
    model_frac = frac_total % 65536;
    sec_total  = model_sec;
    if (c.step) begin
      if (c.step_neg) begin
        ns_total  = ns_total - longint'(c.step_ns);
        sec_total = sec_total - longint'(c.step_sec);
      end else begin
        ns_total  = ns_total + longint'(c.step_ns);
        sec_total = sec_total + longint'(c.step_sec);
      end
    end
    while (ns_total < 0) begin
      ns_total += NsPerSec;
      sec_total -= 1;
      if (c.step) steps_back_borrow++;
    end
    if (c.step && !c.step_neg && ns_total >= NsPerSec) steps_fwd_carry++;
    if (ns_total >= 2 * NsPerSec) double_carry++;
    if (!c.step && ns_total >= NsPerSec) wraps++;
    if (c.step) begin
      if (c.step_neg) steps_back++;
      else steps_fwd++;
    end
    sec_total += ns_total / NsPerSec;
    ns_total  = ns_total % NsPerSec;
    model_sec = sec_total & SecMask;
    model_ns  = ns_total;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_sec  <= 0;
      model_ns   <= 0;
      model_frac <= 0;
      ctl_delay  <= '0;
    end else begin
      model_step(ctl_delay);
      ctl_delay <= ctl;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: run did not end");
  end

  always @(negedge clk) begin
    if (rst_n && counter_check) begin
      checks++;
      if (time_out.sec != model_sec[SEC_W-1:0] || time_out.ns != model_ns[NS_W-1:0] ||
          time_out.frac != model_frac[FRAC_W-1:0]) begin
        $fatal(1, "cycle %0d: time %0d.%09d+%0d, model %0d.%09d+%0d", cycle, time_out.sec,
               time_out.ns, time_out.frac, model_sec, model_ns, model_frac);
      end
    end
  end

  // Stimulus helpers
  function automatic logic [NS_W-1:0] edge_ns();
    case ($urandom_range(
        0, 4
    ))
      0: return NS_W'(NsPerSec - 1 - longint'($urandom_range(0, 300)));
      1: return NS_W'($urandom_range(0, 300));
      2: return NS_W'(NsPerSec - 1);
      default: return NS_W'($urandom_range(0, 999_999_999));
    endcase
  endfunction

  function automatic logic [SEC_W-1:0] edge_sec();
    case ($urandom_range(
        0, 3
    ))
      0: return SEC_W'($urandom_range(0, 3));
      1: return SEC_W'(SecMask - longint'($urandom_range(0, 3)));
      default: return {16'($urandom), $urandom};
    endcase
  endfunction

  task automatic pick_incr();
    case ($urandom_range(
        0, 5
    ))
      0: begin
        ctl.incr_ns   = 8'd3;
        ctl.incr_frac = 16'h2000;
      end
      1: begin
        ctl.incr_ns   = 8'd255;
        ctl.incr_frac = 16'hFFFF;
      end
      2: begin
        ctl.incr_ns   = 8'd0;
        ctl.incr_frac = 16'h0001;
      end
      3: begin
        ctl.incr_ns   = 8'd8;
        ctl.incr_frac = 16'h0000;
      end
      default: begin
        ctl.incr_ns   = 8'($urandom);
        ctl.incr_frac = 16'($urandom);
      end
    endcase
  endtask
  // Schedule model of one list, computed from the list and the rules alone
  localparam longint Never = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam int OpSet = 0;
  localparam int OpHold = 1;
  localparam int OpRelease = 2;

  class Sched;
    int len;
    int op[];
    int st[];
    longint iv[];
    longint ct;
    longint ext;
    longint ha;
    longint cct;
    longint base;
  endclass

  typedef struct {
    longint t;
    int st;
    int op;
    bit swap;
    longint ha;
  } gev_t;

  typedef struct {
    longint t;
    int prio;
    bit val;
  } hev_t;

  // A hold raised ahead for an entry that the main walker reaches at main_t
  // (Never when the list is swapped out first)
  typedef struct {
    longint t;
    longint main_t;
    int seg;
  } up_t;

  class ListModel;
    bit port;
    int admin_st;
    Sched segs[$];
    gev_t ev[$];
    gev_t adv[$];
    up_t ups[$];
    int ev_seg[$];
    hev_t hev[$];
    longint nclose[][NUM_CLASSES];
    bit closes[NUM_CLASSES];
    int gi;
    int hi;
    bit hold_v;
    longint pend_from;
    longint pend_to;
    int changes;

    function new(bit is_port);
      port = is_port;
      admin_st = is_port ? 8'hFF : 1;
      pend_from = Never;
      pend_to = -1;
    endfunction

    // Entry starts of one segment up to its end
    function automatic void gen_seg(Sched s, longint seg_end, longint horizon, bit to_adv);
      longint start = s.cct;
      bit first = 1'b1;
      while (start < seg_end && start < horizon) begin
        longint cycle_end = start + s.ct;
        longint t = start;
        if (seg_end < start + s.ct + s.ext) cycle_end = seg_end;
        for (int i = 0; i < s.len; i++) begin
          longint e;
          gev_t   g;
          if (t >= cycle_end) break;
          g.t = t;
          g.st = s.st[i];
          g.op = s.op[i];
          g.swap = first;
          g.ha = s.ha;
          if (to_adv) adv.push_back(g);
          else ev.push_back(g);
          first = 1'b0;
          e = t + s.iv[i];
          if (i == s.len - 1 || e >= cycle_end) break;
          t = e;
        end
        start = cycle_end;
      end
    endfunction

    // True when some hold was raised at or before t for an entry the main
    // walker reaches after t; first_seg limits it to one segment
    function automatic bit held_ahead(longint t, int first_seg);
      int lo = 0;
      int hi = ups.size();
      while (lo < hi) begin
        int mid = (lo + hi) / 2;
        if (ups[mid].t < t - 64'd1000) lo = mid + 1;
        else hi = mid;
      end
      for (int j = lo; j < ups.size(); j++) begin
        if (ups[j].t > t) break;
        if (ups[j].main_t > t && ups[j].seg >= first_seg) return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic void regen(longint horizon, longint now);
      hev_t h;
      up_t  u;
      ev.delete();
      adv.delete();
      ups.delete();
      hev.delete();
      for (int k = 0; k < segs.size(); k++) begin
        longint seg_end = k + 1 < segs.size() ? segs[k+1].cct : Never;
        longint adv_end = k + 1 < segs.size() ? segs[k+1].cct - segs[k+1].ha + segs[k].ha : Never;
        gen_seg(segs[k], seg_end, horizon, 1'b0);
        gen_seg(segs[k], adv_end, horizon, 1'b1);
        for (int j = 0; j < adv.size(); j++) begin
          if (adv[j].op != OpHold) continue;
          u.t = adv[j].t - adv[j].ha;
          u.main_t = adv[j].t < seg_end ? adv[j].t : Never;
          u.seg = k;
          ups.push_back(u);
        end
        adv.delete();
      end
      ups.sort() with (item.t);

      // Hold edges
      for (int j = 0; j < ev.size(); j++) begin
        int seg = 0;
        for (int k = 0; k < segs.size(); k++) if (segs[k].cct <= ev[j].t) seg = k;
        if (ev[j].swap) begin
          h.t = ev[j].t;
          h.prio = 0;
          h.val = ev[j].op == OpHold || held_ahead(ev[j].t, seg);
          hev.push_back(h);
        end else if (ev[j].op == OpRelease && !held_ahead(ev[j].t, 0)) begin
          h.t = ev[j].t;
          h.prio = 1;
          h.val = 1'b0;
          hev.push_back(h);
        end
      end
      foreach (ups[j]) begin
        h.t = ups[j].t;
        h.prio = 2;
        h.val = 1'b1;
        hev.push_back(h);
      end
      hev.sort() with (item.t * 4 + item.prio);

      // Next close of each class after each entry start
      nclose = new[ev.size() + 1];
      for (int c = 0; c < NUM_CLASSES; c++) nclose[ev.size()][c] = -1;
      for (int j = ev.size() - 1; j >= 0; j--) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          nclose[j][c] = !ev[j].st[c] ? ev[j].t : nclose[j+1][c];
        end
      end
      if (segs.size() > 0) begin
        Sched s = segs[segs.size()-1];
        for (int c = 0; c < NUM_CLASSES; c++) closes[c] = 1'b0;
        for (int j = 0; j < ev.size(); j++) begin
          if (ev[j].t >= s.cct && ev[j].t < s.cct + s.ct) begin
            for (int c = 0; c < NUM_CLASSES; c++) if (!ev[j].st[c]) closes[c] = 1'b1;
          end
        end
      end
      gi = 0;
      hi = 0;
      hold_v = 1'b0;
      void'(advance(now));
    endfunction

    function automatic int advance(longint now);
      int moved = 0;
      while (gi < ev.size() && ev[gi].t <= now) begin
        gi++;
        moved++;
      end
      while (hi < hev.size() && hev[hi].t <= now) begin
        hold_v = hev[hi].val;
        hi++;
      end
      return moved;
    endfunction

    function automatic void dump(longint now);
      foreach (segs[k]) begin
        $display("  segment %0d: cct %0d ct %0d ext %0d ha %0d len %0d", k, segs[k].cct,
                 segs[k].ct, segs[k].ext, segs[k].ha, segs[k].len);
        for (int i = 0; i < segs[k].len; i++) begin
          $display("    entry %0d: op %0d state 0x%0h interval %0d", i, segs[k].op[i],
                   segs[k].st[i], segs[k].iv[i]);
        end
      end
      for (int j = (gi > 4 ? gi - 4 : 0); j < gi + 3 && j < ev.size(); j++) begin
        $display("  event %0d at %0d (now %0d): state 0x%0h op %0d swap %0b", j, ev[j].t,
                 ev[j].t - now, ev[j].st, ev[j].op, ev[j].swap);
      end
      for (int j = (hi > 4 ? hi - 4 : 0); j < hi + 3 && j < hev.size(); j++) begin
        $display("  hold edge %0d at %0d (now %0d): %0b", j, hev[j].t, hev[j].t - now, hev[j].val);
      end
    endfunction

    function automatic int state();
      return gi == 0 ? admin_st : ev[gi-1].st;
    endfunction

    function automatic bit hold();
      return hold_v;
    endfunction

    // -1 when the figure is not known from the events generated
    function automatic longint ttc(int c, longint now);
      int st = state();
      if (!st[c]) return 0;
      if (nclose[gi][c] >= 0) return nclose[gi][c] - now;
      if (!closes[c]) return longint'(TTC_NEVER);
      return -1;
    endfunction
  endclass

  // First cycle start at or after the target
  function automatic longint roll(longint base, longint ct, longint target);
    longint k;
    if (base >= target) return base;
    k = (target - base + ct - 1) / ct;
    return base + k * ct;
  endfunction

  // Gate checks against the models, every cycle
  ListModel models[NumLists];
  bit gate_check = 1'b0;
  longint horizon = 0;
  longint prev_exact = 0;
  bit prev_valid = 1'b0;
  bit regen_due[NumLists];
  bit step_pending = 1'b0;
  longint step_delta = 0;
  longint step_n[NumLists];
  bit step_was_pending[NumLists];
  int step_arm_cycle = 0;
  int step_applied = 0;
  int step_delay_max = 0;
  int gate_changes = 0;
  int hold_edges = 0;
  int ticks = 0;
  int ttc_checks = 0;
  int change_done_seen = 0;
  int config_err_seen = 0;
  int hold_dropped_at_swap = 0;
  int releases_ignored = 0;
  bit prev_hold[NUM_NET_PORTS];
  bj_port_gate_t [NUM_NET_PORTS-1:0] prev_gate;

  function automatic longint lin_of(bj_time_t t);
    return longint'(t.sec) * NsPerSec + longint'(t.ns);
  endfunction

  function automatic longint exact_of(bj_time_t t);
    return lin_of(t) * 65536 + longint'(t.frac);
  endfunction

  function automatic int list_state(int l);
    if (l < NUM_NET_PORTS) return int'(port_gate[l].open);
    return int'({
      sgate[l-NUM_NET_PORTS].ipv, sgate[l-NUM_NET_PORTS].ipv_valid, sgate[l-NUM_NET_PORTS].open
    });
  endfunction

  always @(negedge clk) begin
    if (rst_n && gate_check) begin
      longint now;
      longint exact;
      bit jumped;
      now = lin_of(time_out);
      exact = exact_of(time_out);
      jumped = prev_valid && exact != prev_exact + IncFrac;

      // A step moves every schedule with the counter and restarts each list
      if (jumped) begin
        if (!step_pending) $fatal(1, "cycle %0d: time jumped without a step", cycle);
        if (exact - prev_exact - IncFrac != step_delta * 65536) begin
          $fatal(1, "cycle %0d: time moved by %0d/65536 ns, step %0d ns", cycle,
                 exact - prev_exact - IncFrac, step_delta);
        end
        step_pending = 1'b0;
        step_applied++;
        if (cycle - step_arm_cycle > step_delay_max) step_delay_max = cycle - step_arm_cycle;
        for (int l = 0; l < NumLists; l++) begin
          ListModel m;
          int n;
          m = models[l];
          n = m.segs.size();
          if (n == 0) continue;
          for (int k = 0; k < n; k++) m.segs[k].cct += step_delta;
          if (step_was_pending[l]) begin
            m.segs[n-1].cct = step_n[l];
          end else begin
            Sched s;
            s = new m.segs[n-1];
            s.cct = step_n[l];
            m.segs.push_back(s);
          end
          m.pend_from = now;
          m.pend_to = step_n[l];
          regen_due[l] = 1'b1;
        end
        horizon += step_delta;
      end

      for (int l = 0; l < NumLists; l++) begin
        ListModel m;
        int moved;
        int want;
        int got;
        m = models[l];
        if (m == null) continue;
        if (regen_due[l]) begin
          m.regen(horizon, jumped ? (prev_exact / 65536) + step_delta : prev_exact / 65536);
          regen_due[l] = 1'b0;
        end
        moved = m.advance(now);
        want  = m.state();
        got   = list_state(l);
        checks++;
        if (want != got) begin
          m.dump(now);
          $fatal(1, "cycle %0d time %0d: list %0d gates 0x%0h, expected 0x%0h", cycle, now, l, got,
                 want);
        end
        if (l < NUM_NET_PORTS) begin
          bit hold_want;
          hold_want = m.hold();
          if (port_gate[l].hold != hold_want) begin
            m.dump(now);
            $fatal(1, "cycle %0d time %0d: port %0d hold %0b, expected %0b", cycle, now, l,
                   port_gate[l].hold, hold_want);
          end
          if (port_gate[l].hold != prev_hold[l]) hold_edges++;
          if (port_gate[l].open != prev_gate[l].open) gate_changes++;
          prev_hold[l] = port_gate[l].hold;
          prev_gate[l] = port_gate[l];
          if (now < m.pend_from || now > m.pend_to) begin
            for (int c = 0; c < NUM_CLASSES; c++) begin
              longint t;
              t = m.ttc(c, now);
              if (t < 0) continue;
              ttc_checks++;
              if (longint'(port_gate[l].ttc[c]) != t) begin
                m.dump(now);
                $fatal(1, "cycle %0d time %0d: port %0d class %0d ttc %0d, expected %0d", cycle,
                       now, l, c, port_gate[l].ttc[c], t);
              end
            end
          end
        end else begin
          if (sgate[l-NUM_NET_PORTS].tick != (moved > 0)) begin
            m.dump(now);
            $fatal(1, "cycle %0d time %0d: stream gate %0d tick %0b, %0d entries started", cycle,
                   now, l - NUM_NET_PORTS, sgate[l-NUM_NET_PORTS].tick, moved);
          end
          if (moved > 0) ticks++;
        end
      end
      if (evt.change_done) change_done_seen++;
      if (evt.config_err) config_err_seen++;
      prev_exact = exact;
      prev_valid = 1'b1;
    end
  end

  // No error from reset until the first request that should fail
  bit errors_allowed = 1'b0;
  always @(negedge clk) begin
    if (rst_n && !errors_allowed) begin
      if (evt.config_err) $fatal(1, "cycle %0d: config_err pulse with no request", cycle);
      if (tbl_rsp_valid && tbl_rsp.err) $fatal(1, "cycle %0d: table error with no request", cycle);
    end
  end

  // Table responses stay zero between answers
  always @(negedge clk) begin
    if (rst_n && !tbl_rsp_valid && tbl_rsp != '0) $fatal(1, "table response not zero while idle");
  end

  // Bus helpers
  task automatic reg_access(input bit wr, input int addr, input int data, output int rdata,
                            output bit err);
    @(negedge clk);
    reg_req = '0;
    reg_req.wr = wr;
    reg_req.rd = !wr;
    reg_req.word = addr[AXIL_ADDR_W-1:2];
    reg_req.wdata = data;
    reg_req.strb = 4'hF;
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.ack) @(negedge clk);
    rdata = reg_rsp.rdata;
    err   = reg_rsp.err;
  endtask

  task automatic reg_write(input int addr, input int data, input bit want_err = 1'b0);
    int rdata;
    bit err;
    reg_access(1'b1, addr, data, rdata, err);
    if (err != want_err)
      $fatal(1, "register write 0x%0h: err %0b, expected %0b", addr, err, want_err);
  endtask

  task automatic reg_read(input int addr, output int data, input bit want_err = 1'b0);
    bit err;
    reg_access(1'b0, addr, 0, data, err);
    if (err != want_err)
      $fatal(1, "register read 0x%0h: err %0b, expected %0b", addr, err, want_err);
  endtask

  task automatic tbl_access(input bj_tbl_e target, input bj_tbl_op_e op, input int index,
                            input logic [63:0] wdata, output logic [63:0] rdata, output bit err);
    @(negedge clk);
    tbl_valid = 1'b1;
    tbl_req = '0;
    tbl_req.target = target;
    tbl_req.op = op;
    tbl_req.index = TBL_INDEX_W'(index);
    tbl_req.wdata = TBL_DATA_W'(wdata);
    #0.1;
    while (!tbl_ready) begin
      @(negedge clk);
      #0.1;
    end
    @(negedge clk);
    tbl_valid = 1'b0;
    tbl_req   = '0;
    while (!tbl_rsp_valid) @(negedge clk);
    rdata = tbl_rsp.rdata[63:0];
    err   = tbl_rsp.err;
  endtask

  // New models, reset, set the time, program the setup lead and start
  // checking afresh
  task automatic fresh_start(input logic [SEC_W-1:0] sec, input longint span);
    gate_check = 1'b0;
    for (int l = 0; l < NumLists; l++) begin
      models[l] = new(l < NUM_NET_PORTS);
      regen_due[l] = 1'b0;
    end
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
    ctl.set = 1'b1;
    ctl.set_value = '{sec: sec, ns: 32'd0, frac: 16'd0};
    @(negedge clk);
    ctl.set = 1'b0;
    repeat (100) @(negedge clk);
    reg_write(32'h2400, int'(Lead));
    for (int l = 0; l < NumLists; l++) regen_due[l] = 1'b1;
    horizon = lin_of(time_out) + span;
    prev_valid = 1'b0;
    gate_check = 1'b1;
  endtask

  function automatic int list_base(int l);
    return l < NUM_NET_PORTS ? 32'h2000 + 32'h80 * l : 32'h3000 + 32'h40 * (l - NUM_NET_PORTS);
  endfunction

  function automatic logic [63:0] entry_bits(int l, Sched s, int i);
    if (l < NUM_NET_PORTS) return {22'd0, 2'(s.op[i]), 8'(s.st[i]), 32'(s.iv[i])};
    return {27'd0, 5'(s.st[i]), 32'(s.iv[i])};
  endfunction

  // Writes the admin list and parameters of list l
  task automatic load_list(int l, Sched s);
    logic [63:0] rdata;
    bit err;
    int a = list_base(l);
    for (int i = 0; i < s.len; i++) begin
      tbl_access(l < NUM_NET_PORTS ? TBL_GCL : TBL_SGCL, TBL_OP_WRITE,
                 l < NUM_NET_PORTS ? l * GCL_ENTRIES + i : (l - NUM_NET_PORTS) * SGCL_ENTRIES + i,
                 entry_bits(l, s, i), rdata, err);
      if (err) $fatal(1, "list %0d entry %0d write refused", l, i);
    end
    reg_write(a + 8, s.len);
    reg_write(a + 12, int'(s.ct));
    reg_write(a + 16, int'(s.ext));
    reg_write(a + 20, int'(s.base % NsPerSec));
    reg_write(a + 24, int'((s.base / NsPerSec) & 64'hFFFF_FFFF));
    reg_write(a + 28, int'((s.base / NsPerSec) >> 32));
    if (l < NUM_NET_PORTS) reg_write(a + 60, int'(s.ha));
  endtask

  // Requests the change; returns the time of the request cycle
  task automatic request_change(int l, output longint t_req);
    @(negedge clk);
    t_req = lin_of(time_out);
    reg_write(list_base(l), 3);
  endtask

  task automatic read_change_time(int l, output longint cct);
    int ns;
    int lo;
    int hi;
    int status;
    int a = list_base(l);
    do begin
      repeat (20) @(negedge clk);
      reg_read(a + 32, status);
    end while (!status[5]);
    reg_read(a + 48, ns);
    reg_read(a + 52, lo);
    reg_read(a + 56, hi);
    cct = (longint'(unsigned'(hi)) << 32 | longint'(unsigned'(lo))) * NsPerSec +
        longint'(unsigned'(ns));
  endtask

  function automatic Sched random_list(int l, int len, longint iv_min, longint iv_max);
    Sched   s = new;
    longint sum = 0;
    s.len = len;
    s.op  = new[len];
    s.st  = new[len];
    s.iv  = new[len];
    for (int i = 0; i < len; i++) begin
      s.op[i] = l < NUM_NET_PORTS ? $urandom_range(0, 2) : 0;
      s.st[i] = l < NUM_NET_PORTS ? $urandom_range(0, 255) : $urandom_range(0, 31);
      s.iv[i] = longint'($urandom_range(int'(iv_min), int'(iv_max)));
      sum += s.iv[i];
    end
    case ($urandom_range(
        0, 2
    ))
      0: s.ct = sum;
      1: s.ct = sum + longint'($urandom_range(100, 400));
      default: s.ct = sum - longint'($urandom_range(0, int'(s.iv[len-1] - iv_min)));
    endcase
    s.ext = 0;
    s.ha  = l < NUM_NET_PORTS ? longint'($urandom_range(0, 300)) : 0;
    return s;
  endfunction

  function automatic Sched fixed_list(int len, int ops[], int sts[], longint ivs[], longint ct,
                                      longint ha);
    Sched s = new;
    s.len = len;
    s.op  = new[len];
    s.st  = new[len];
    s.iv  = new[len];
    for (int i = 0; i < len; i++) begin
      s.op[i] = ops[i];
      s.st[i] = sts[i];
      s.iv[i] = ivs[i];
    end
    s.ct  = ct;
    s.ext = 0;
    s.ha  = ha;
    return s;
  endfunction

  // Adds a scheduled change to the model of list l
  task automatic expect_change(int l, Sched s, longint cct, longint t_req);
    ListModel m = models[l];
    s.cct = cct;
    m.segs.push_back(s);
    m.pend_from = t_req;
    m.pend_to   = cct;
    m.changes++;
    regen_due[l] = 1'b1;
  endtask

  int swap_lists[4] = '{3, 6, NUM_NET_PORTS + 3, NUM_NET_PORTS + 40};

  task automatic load_base(int l, Sched s);
    int a = list_base(l);
    reg_write(a + 20, int'(s.base % NsPerSec));
    reg_write(a + 24, int'((s.base / NsPerSec) & 64'hFFFF_FFFF));
    reg_write(a + 28, int'((s.base / NsPerSec) >> 32));
  endtask

  // Waits until every possible change time of a request made now meets a
  // rule; the engine samples the time up to max_delay ns after the request
  function automatic bit in_hold_window(longint t, longint base, longint ct, longint ha,
                                        longint hold_len);
    longint off = (t - base) % ct;
    return off < hold_len || off > ct - ha;
  endfunction

  task automatic arm_step(bit neg, longint sec, longint ns);
    longint delta = (neg ? -1 : 1) * (sec * NsPerSec + ns);
    longint arm;
    @(negedge clk);
    arm = lin_of(time_out);
    for (int l = 0; l < NumLists; l++) begin
      ListModel m = models[l];
      int n = m.segs.size();
      if (n == 0) continue;
      step_was_pending[l] = m.segs[n-1].cct > arm;
      step_n[l] =
          roll(m.segs[n-1].base, m.segs[n-1].ct, arm + delta + StepMargin + Lead + m.segs[n-1].ha);
    end
    step_delta = delta;
    step_pending = 1'b1;
    step_arm_cycle = cycle;
    ctl.step = 1'b1;
    ctl.step_neg = neg;
    ctl.step_sec = SEC_W'(sec);
    ctl.step_ns = NS_W'(ns);
    @(negedge clk);
    ctl.step = 1'b0;
  endtask

  task automatic run_until(longint t);
    while (lin_of(time_out) < t) @(negedge clk);
  endtask

  int start_delay = 0;

  initial begin
    int action;
    void'($urandom(32'h7153));
    ctl = '0;
    ctl.incr_ns = 8'd3;
    ctl.incr_frac = 16'h2000;
    reg_req = '0;
    tbl_valid = 1'b0;
    tbl_req = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    counter_check = 1'b1;

    // Plain counting from zero first
    repeat (2000) @(negedge clk);

    while (cycle < NumCycles && !DENSE_ONLY && !$test$plusargs(
        "gate_only"
    )) begin
      @(negedge clk);
      ctl.set  = 1'b0;
      ctl.step = 1'b0;
      action   = $urandom_range(0, 999);
      if (action < 2) begin
        pick_incr();
      end else if (action < 8) begin
        ctl.set = 1'b1;
        ctl.set_value.sec = edge_sec();
        ctl.set_value.ns = edge_ns();
        ctl.set_value.frac = 16'($urandom);
        ctl.step = $urandom_range(0, 3) == 0;
        ctl.step_ns = edge_ns();
      end else if (action < 20) begin
        ctl.step = 1'b1;
        ctl.step_neg = 1'($urandom);
        ctl.step_ns = edge_ns();
        ctl.step_sec = $urandom_range(0, 1) == 0 ? SEC_W'($urandom_range(0, 2)) : edge_sec();
      end else if (action < 22) begin
        // Back-to-back steps
        ctl.step = 1'b1;
        ctl.step_neg = 1'($urandom);
        ctl.step_ns = edge_ns();
        ctl.step_sec = SEC_W'($urandom_range(0, 1));
        @(negedge clk);
        ctl.step_neg = ~ctl.step_neg;
        ctl.step_ns  = edge_ns();
      end else if (action < 26) begin
        // Set next to a second boundary, then a step of almost a second
        ctl.set = 1'b1;
        ctl.set_value.sec = edge_sec();
        ctl.set_value.ns = action == 25 ? NS_W'($urandom_range(0, 20)) :
            NS_W'(NsPerSec - 1 - longint'($urandom_range(0, 20)));
        ctl.set_value.frac = 16'($urandom);
        @(negedge clk);
        ctl.set = 1'b0;
        ctl.step = 1'b1;
        ctl.step_neg = action == 25;
        ctl.step_ns = NS_W'(NsPerSec - 1 - longint'($urandom_range(0, 20)));
        ctl.step_sec = SEC_W'($urandom_range(0, 1));
      end else if (cycle == NumCycles / 2) begin
        // Reset in the middle of the run
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    @(negedge clk);
    ctl.set  = 1'b0;
    ctl.step = 1'b0;
    repeat (4) @(negedge clk);

    $display(
        "time run: %0d wraps, %0d sets (%0d with step), %0d forward steps (%0d carry, %0d double), %0d back steps (%0d borrow)",
        wraps, sets, set_and_step, steps_fwd, steps_fwd_carry, double_carry, steps_back,
        steps_back_borrow);
    if (!DENSE_ONLY && !$test$plusargs(
            "gate_only"
        ) && (wraps < 100 || sets < 100 || set_and_step < 10 || steps_fwd_carry < 100 ||
              double_carry < 20 || steps_back_borrow < 100))
      $fatal(1, "run did not reach every case");
    counter_check = 1'b0;

    if (!$test$plusargs("edge_only")) begin
      gate_run();
      if (DENSE_ONLY || $test$plusargs("dense")) dense_run();
    end
    if (DENSE_ONLY) edge_run();

    // GATE_SETUP_LEAD is [30:0], so bit 31 reads 0. This comes last, because
    // the accesses would shift every schedule behind them.
    begin
      int rd;
      reg_write(32'h2400, 32'hFFFF_FFFF);
      reg_read(32'h2400, rd);
      if (rd != 32'h7FFF_FFFF) $fatal(1, "GATE_SETUP_LEAD read 0x%0h after writing all ones", rd);
    end

    if (DENSE_ONLY) $display("PASS tb_gate_dense: %0d checks", checks);
    else if ($test$plusargs("dense")) $display("PASS tb_time_gate_dense: %0d checks", checks);
    else if (start_delay != 0)
      $display("PASS tb_time_gate_delay%0d: %0d checks", start_delay, checks);
    else $display("PASS tb_time_gate: %0d checks", checks);
    $finish;
  end

  // Gate scenario
  task automatic gate_run();
    Sched lists[NumLists];
    longint t0;
    longint t_req;
    longint cct;
    longint last_cct;
    longint latest;
    logic [63:0] rdata;
    bit err;
    int rd;
    int swaps = 0;
    int init_cycles = 0;
    bit hold_before;
    bit hold_after;
    longint t_before;

    for (int l = 0; l < NumLists; l++) begin
      models[l] = new(l < NUM_NET_PORTS);
      regen_due[l] = 1'b0;
    end
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      prev_hold[p] = 1'b0;
      prev_gate[p] = '0;
    end

    // Fresh start at 1,000 s with the reset increment
    @(negedge clk);
    rst_n = 1'b0;
    ctl = '0;
    ctl.incr_ns = 8'd3;
    ctl.incr_frac = 16'h2000;
    @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) begin
      @(negedge clk);
      init_cycles++;
    end
    if (init_cycles > INIT_CYCLES_MAX) $fatal(1, "initialization took %0d cycles", init_cycles);

    // Status after reset
    for (int l = 0; l < NumLists; l++) begin
      reg_read(list_base(l) + 32, rd);
      if (rd != 0) $fatal(1, "list %0d GATE_STATUS 0x%0h after reset", l, rd);
    end
    ctl.set = 1'b1;
    ctl.set_value = '{sec: 48'd1000, ns: 32'd0, frac: 16'd0};
    @(negedge clk);
    ctl.set = 1'b0;
    repeat (100) @(negedge clk);
    for (int l = 0; l < NumLists; l++) regen_due[l] = 1'b1;
    horizon = lin_of(time_out) + 64'd900_000;
    gate_check = 1'b1;

    // Registers
    reg_read(32'h2004, rd);
    if (rd != 32'hFF) $fatal(1, "ADMIN_GATE_STATES reset 0x%0h", rd);
    reg_read(32'h3004, rd);
    if (rd != 1) $fatal(1, "ADMIN_STATE reset 0x%0h", rd);
    reg_read(32'h2400, rd);
    if (rd != 2048) $fatal(1, "GATE_SETUP_LEAD reset %0d", rd);
    reg_read(32'h2500, rd, 1'b1);
    reg_read(32'h303C, rd, 1'b1);
    reg_write(32'h2014, 1_000_000_000, 1'b1);
    reg_write(32'h2400, int'(Lead));
    errors_allowed = 1'b1;
    reg_write(32'h2000, 3);
    repeat (4) @(negedge clk);
    reg_read(32'h2020, rd);
    if (!rd[2] || config_err_seen != 1) $fatal(1, "empty list not refused: status 0x%0h", rd);
    reg_write(32'h2020, 4);
    reg_write(32'h2000, 0);
    tbl_access(TBL_GCL, TBL_OP_DELETE, 0, '0, rdata, err);
    if (!err) $fatal(1, "table delete accepted");
    tbl_access(TBL_SGCL, TBL_OP_READ, NUM_SGATES * SGCL_ENTRIES, '0, rdata, err);
    if (!err) $fatal(1, "stream gate index past the lists accepted");
    tbl_access(TBL_GCL, TBL_OP_WRITE, 16'h8000, '0, rdata, err);
    if (!err) $fatal(1, "operational list write accepted");

    // Idle before the list run, to move every schedule behind it
    if ($value$plusargs("start_delay=%d", start_delay)) repeat (start_delay) @(negedge clk);

    // One list per port, with lengths 1, 2, 256 and random ones
    lists[0] = fixed_list(1, '{0}, '{8'h3C}, '{1000}, 1000, 0);
    lists[1] = fixed_list(2, '{1, 2}, '{8'h01, 8'hFE}, '{600, 400}, 1000, 200);
    lists[2] = random_list(2, GCL_ENTRIES, 100, 100);
    lists[2].ct = 100 * GCL_ENTRIES;
    lists[2].ha = 60;
    lists[3] = random_list(3, $urandom_range(8, 40), 100, 500);
    lists[4] = random_list(4, $urandom_range(1, GCL_ENTRIES), 100, 2000);
    lists[5] = fixed_list(
        5,
        '{1, 2, 1, 0, 2},
        '{8'h0F, 8'hF0, 8'h0F, 8'hFF, 8'h33},
        '{300, 150, 300, 250, 400},
        1400,
        200
    );
    lists[6] = random_list(6, $urandom_range(3, 20), 100, 300);
    lists[7] = random_list(7, $urandom_range(1, GCL_ENTRIES), 100, 400);
    for (int l = NUM_NET_PORTS; l < NumLists; l++) begin
      lists[l] = random_list(l, $urandom_range(1, SGCL_ENTRIES), 100, 400);
    end
    for (int l = 0; l < NumLists; l++) load_list(l, lists[l]);

    // Every list starts in the future, so its change time is its base time
    t0 = lin_of(time_out);
    latest = 0;
    for (int l = 0; l < NumLists; l++) begin
      lists[l].base = t0 + 64'd80_000 + 64'd13 * l;
      if (lists[l].base > latest) latest = lists[l].base;
      load_base(l, lists[l]);
    end
    for (int l = 0; l < NumLists; l++) begin
      request_change(l, t_req);
      expect_change(l, lists[l], lists[l].base, t_req);
    end
    tbl_access(TBL_GCL, TBL_OP_WRITE, 0, entry_bits(0, lists[0], 0), rdata, err);
    if (!err) $fatal(1, "write to a locked list accepted");
    reg_write(list_base(4), 3, 1'b1);
    for (int l = 0; l < NumLists; l += 7) begin
      read_change_time(l, cct);
      if (cct != lists[l].base)
        $fatal(1, "list %0d change time %0d, expected %0d", l, cct, lists[l].base);
    end
    run_until(latest + 64'd100_000);
    swaps += NumLists;

    // Swap inside the hold window with a base time in the past; the new list
    // has no hold entries, so hold must drop at the change time
    begin
      Sched s = fixed_list(2, '{0, 0}, '{8'hFF, 8'h0F}, '{300, 300}, 600, 0);
      s.base = lists[1].base;
      load_list(1, s);
      forever begin
        longint now;
        longint first;
        longint last;
        @(negedge clk);
        now   = lin_of(time_out);
        first = roll(s.base, s.ct, now + Lead);
        last  = roll(s.base, s.ct, now + 300 + Lead);
        if (first == last && in_hold_window(first, lists[1].base, 1000, 200, 600)) break;
      end
      request_change(1, t_req);
      cct = roll(s.base, s.ct, t_req + Lead);
      expect_change(1, s, cct, t_req);
      read_change_time(1, last_cct);
      if (last_cct != cct) $fatal(1, "port 1 change time %0d, expected %0d", last_cct, cct);
      // Last cycle before the change time, then the first at or after it.
      // A step of 4 ns can land exactly on the change time.
      run_until(cct - 10);
      while (lin_of(time_out) < cct) begin
        hold_before = port_gate[1].hold;
        t_before = lin_of(time_out);
        @(negedge clk);
      end
      hold_after = port_gate[1].hold;
      if (!hold_before || hold_after)
        $fatal(
            1,
            "hold did not drop at the swap: hold %0b at %0d ns then %0b at %0d ns, change time %0d, old base %0d",
            hold_before,
            t_before,
            hold_after,
            lin_of(time_out),
            cct,
            lists[1].base
        );
      hold_dropped_at_swap++;
      swaps++;
      lists[1] = s;
    end

    // Random swaps mid-cycle with base times in the past and an extension
    foreach (swap_lists[k]) begin
      int l = swap_lists[k];
      Sched s = random_list(
          l, l < NUM_NET_PORTS ? $urandom_range(8, 40) : $urandom_range(4, 32), 100, 400
      );
      longint delay;
      s.base = lists[l].base - 64'd777;
      s.ext  = longint'($urandom_range(0, 600));
      delay  = l < NUM_NET_PORTS ? 64'd400 + 64'd13 * s.len : 64'd300;
      load_list(l, s);
      forever begin
        longint now;
        @(negedge clk);
        now = lin_of(time_out);
        if (roll(s.base, s.ct, now + Lead + s.ha) == roll(s.base, s.ct, now + delay + Lead + s.ha))
          break;
      end
      request_change(l, t_req);
      cct = roll(s.base, s.ct, t_req + Lead + s.ha);
      expect_change(l, s, cct, t_req);
      reg_write(list_base(l), 3, 1'b1);
      read_change_time(l, last_cct);
      if (last_cct != cct) $fatal(1, "list %0d change time %0d, expected %0d", l, last_cct, cct);
      run_until(cct + 64'd5000);
      swaps++;
      lists[l] = s;
    end
    run_until(lin_of(time_out) + 64'd30_000);

    // Copy-back: the admin list reads as written, as does the running one
    tbl_access(TBL_GCL, TBL_OP_READ, GCL_ENTRIES + 1, '0, rdata, err);
    if (err || rdata != entry_bits(1, lists[1], 1))
      $fatal(1, "admin entry 0x%0h after swap", rdata);
    tbl_access(TBL_GCL, TBL_OP_READ, 16'h8000 + GCL_ENTRIES + 1, '0, rdata, err);
    if (err || rdata != entry_bits(1, lists[1], 1))
      $fatal(1, "running entry 0x%0h after swap", rdata);

    // Steps forward and back while every list runs
    arm_step(1'b0, 3, 123_457);
    while (step_pending) @(negedge clk);
    reg_read(32'h2404, rd);
    if (rd[0]) $fatal(1, "step still armed");
    latest = 0;
    foreach (step_n[l]) if (step_n[l] > latest) latest = step_n[l];
    run_until(latest + 64'd20_000);
    arm_step(1'b1, 2, 999_999_000);
    while (step_pending) @(negedge clk);
    latest = 0;
    foreach (step_n[l]) if (step_n[l] > latest) latest = step_n[l];
    run_until(latest + 64'd20_000);
    gate_check = 1'b0;

    // Clearing ENABLE stops a list at once
    reg_write(list_base(0), 0);
    repeat (4) @(negedge clk);
    reg_read(list_base(0) + 32, rd);
    if (port_gate[0].open != 8'hFF || port_gate[0].hold || port_gate[0].ttc != '1 || rd[1])
      $fatal(1, "port 0 still running after ENABLE cleared");

    // A set stops every running list and leaves the admin states
    begin
      int errors = config_err_seen;
      int pulses = 0;
      @(negedge clk);
      ctl.set = 1'b1;
      ctl.set_value = '{sec: 48'd2000, ns: 32'd0, frac: 16'd0};
      @(negedge clk);
      ctl.set = 1'b0;
      repeat (8) begin
        @(negedge clk);
        if (evt.config_err) pulses++;
      end
      if (pulses != 1) $fatal(1, "%0d config error pulses for a set that stops lists", pulses);
      for (int p = 1; p < NUM_NET_PORTS; p++) begin
        if (port_gate[p].open != 8'hFF || port_gate[p].hold) $fatal(1, "port %0d not stopped", p);
      end
      for (int g = 0; g < NUM_SGATES; g++) begin
        if (!sgate[g].open || sgate[g].ipv_valid) $fatal(1, "stream gate %0d not stopped", g);
      end
      reg_read(list_base(NUM_NET_PORTS + 5) + 32, rd);
      if (rd[1] || !rd[2]) $fatal(1, "stream gate 5 status 0x%0h after a set", rd);
    end

    $display(
        "gate run: %0d port gate changes, %0d hold edges, %0d stream ticks, %0d ttc checks, %0d swaps, %0d steps (longest %0d cycles)",
        gate_changes, hold_edges, ticks, ttc_checks, change_done_seen, step_applied,
        step_delay_max);
    releases_ignored = 0;
    foreach (models[5].ev[j]) begin
      if (models[5].ev[j].op == OpRelease && models[5].held_ahead(models[5].ev[j].t, 0))
        releases_ignored++;
    end
    if (change_done_seen != swaps)
      $fatal(1, "%0d change events for %0d swaps", change_done_seen, swaps);
    if (step_applied != 2 || step_delay_max > StepBound) $fatal(1, "steps not applied in time");
    if (ttc_checks < 100_000 || ticks < 10_000 || hold_edges < 1000 || releases_ignored < 10 ||
        hold_dropped_at_swap != 1)
      $fatal(1, "gate run did not reach every case");

    // A change pending on a port with no list running: ttc runs down to the
    // new list's first close of each class (class 3 closes at the CCT, class 5
    // 400 ns after it, the others never)
    begin
      Sched s;
      longint t_req;
      longint cct;
      int pend_checks = 0;
      s = fixed_list(3, '{0, 0, 0}, '{8'hF7, 8'hDF, 8'hFF}, '{64'd400, 64'd300, 64'd500},
                     64'd1200, 64'd0);
      s.base = lin_of(time_out) + 64'd200_000;
      load_list(0, s);
      request_change(0, t_req);
      read_change_time(0, cct);
      if (cct != s.base) $fatal(1, "port 0 change time %0d, expected %0d", cct, s.base);
      while (lin_of(time_out) + 64'd100 < cct) begin
        longint now;
        @(negedge clk);
        now = lin_of(time_out);
        for (int c = 0; c < NUM_CLASSES; c++) begin
          longint want;
          want = c == 3 ? cct - now : c == 5 ? cct + 400 - now : longint'(TTC_NEVER);
          if (longint'(port_gate[0].ttc[c]) != want) begin
            $fatal(1, "time %0d: port 0 class %0d ttc %0d while its first list is pending, expected %0d",
                   now, c, port_gate[0].ttc[c], want);
          end
          pend_checks++;
        end
      end
      reg_write(list_base(0), 0);
      $display("pending ttc: %0d checks before the first list of port 0", pend_checks);
      if (pend_checks < 10_000) $fatal(1, "pending ttc checked only %0d times", pend_checks);
    end
  endtask
  // Every list changes at 32-cycle intervals in the same clocks. On top of
  // that a port and a stream gate swap 2 clocks after an old entry boundary,
  // port 2 cuts its last entry to 6 ns by the cycle time, port 5 cuts one
  // entry and skips the next, and two steps restart every list.
  // Whether the walkers of a far list see its change time
  function automatic bit far_near(int k);
    return k == 0 ? dut.g_list[4].u_list.cct_near_q : dut.g_list[NUM_NET_PORTS+30].u_list.cct_near_q;
  endfunction

  task automatic dense_run();
    Sched lists[NumLists];
    longint t_req;
    longint cct;
    longint base;
    longint latest;
    int ticks_before;
    int changes_before;
    int swaps_before;
    int swaps = 0;
    int late_swaps[2] = '{3, NUM_NET_PORTS + 20};
    int far_lists[2] = '{4, NUM_NET_PORTS + 30};
    longint far_offsets[2] = '{(64'd1 << 35) + 64'd40_000, (64'd1 << 33) + 64'd20_000};
    int far_steps = 0;

    // Fresh start at 3,000 s
    fresh_start(48'd3000, 64'd700_000);
    ticks_before = ticks;
    changes_before = gate_changes;
    swaps_before = change_done_seen;

    // Lists with 100 ns entries, one base time for all
    for (int l = 0; l < NumLists; l++) begin
      int len = l < NUM_NET_PORTS ? 2 + l : $urandom_range(1, SGCL_ENTRIES);
      lists[l] = random_list(l, len, 100, 100);
      lists[l].ct = 64'd100 * len;
      lists[l].ha = l < NUM_NET_PORTS ? 64'd50 : 64'd0;
    end
    lists[2] = fixed_list(3, '{0, 1, 2}, '{8'hF0, 8'h0F, 8'hAA}, '{100, 100, 100}, 206, 50);
    lists[5] = fixed_list(4, '{2, 0, 1, 0}, '{8'h3C, 8'hC3, 8'h5A, 8'hA5}, '{100, 100, 150, 100},
                          320, 50);
    base = (lin_of(time_out) / 100 + 800) * 100;
    for (int l = 0; l < NumLists; l++) begin
      lists[l].base = base;
      load_list(l, lists[l]);
    end
    for (int l = 0; l < NumLists; l++) begin
      request_change(l, t_req);
      expect_change(l, lists[l], base, t_req);
    end
    run_until(base + 64'd30_000);
    // All 72 lists swap in the same cycle, which gives one change_done pulse
    swaps++;
    if (ticks - ticks_before < NUM_SGATES * 290)
      $fatal(1, "only %0d stream ticks while all lists ran at 100 ns", ticks - ticks_before);

    // Swaps rolled forward to 6 ns after an old entry boundary
    foreach (late_swaps[k]) begin
      int l = late_swaps[k];
      Sched s = random_list(l, 3, 300, 300);
      longint delay = l < NUM_NET_PORTS ? 64'd500 : 64'd300;
      s.ct = 900;
      s.ha = l < NUM_NET_PORTS ? 64'd50 : 64'd0;
      s.base = base + 6;
      load_list(l, s);
      forever begin
        longint now;
        @(negedge clk);
        now = lin_of(time_out);
        if (roll(s.base, s.ct, now + Lead + s.ha) == roll(s.base, s.ct, now + delay + Lead + s.ha))
          break;
      end
      request_change(l, t_req);
      cct = roll(s.base, s.ct, t_req + Lead + s.ha);
      if ((cct - base) % 100 != 6) $fatal(1, "list %0d swap at %0d, not 6 ns past a boundary", l, cct);
      expect_change(l, s, cct, t_req);
      read_change_time(l, latest);
      if (latest != cct) $fatal(1, "list %0d change time %0d, expected %0d", l, latest, cct);
      run_until(cct + 64'd2000);
      swaps++;
    end

    // Steps forward and back restart every list at an arbitrary point
    arm_step(1'b0, 0, 1_234_567);
    while (step_pending) @(negedge clk);
    latest = 0;
    foreach (step_n[l]) if (step_n[l] > latest) latest = step_n[l];
    run_until(latest + 64'd10_000);
    arm_step(1'b1, 0, 777_777);
    while (step_pending) @(negedge clk);
    latest = 0;
    foreach (step_n[l]) if (step_n[l] > latest) latest = step_n[l];
    run_until(latest + 64'd10_000);
    if (step_applied != 4) $fatal(1, "%0d steps applied in all", step_applied);

    // Change times beyond the slot width. Port 4's has the same low 35 bits
    // as a time 40 us ahead, and stream gate 30's is one wake-up lap and
    // 20 us ahead. Neither may swap early. With +far_step a step of 34.4 s
    // then brings each within reach, and it must swap on its rolled time.
    foreach (far_lists[k]) begin
      int l = far_lists[k];
      Sched s = random_list(l, 3, 100, 100);
      longint now = lin_of(time_out);
      s.ct = 300;
      s.ha = l < NUM_NET_PORTS ? 64'd50 : 64'd0;
      s.base = now + far_offsets[k];
      load_list(l, s);
      request_change(l, t_req);
      cct = roll(s.base, s.ct, t_req + Lead + s.ha);
      if (cct != s.base) $fatal(1, "list %0d change time %0d rolled from %0d", l, cct, s.base);
      expect_change(l, s, cct, t_req);
      read_change_time(l, latest);
      if (latest != cct) $fatal(1, "list %0d change time %0d, expected %0d", l, latest, cct);
      if (far_near(k)) $fatal(1, "list %0d shows a change time %0d ns out", l, cct - now);
      run_until(now + 64'd80_000);
      if (change_done_seen - swaps_before != swaps) $fatal(1, "list %0d swapped early", l);
      // Stream gate 30's change time has passed its wake-up, port 4's is still hidden
      if (far_near(k) != (k == 1)) $fatal(1, "list %0d wake-up missed", l);
      if (!$test$plusargs("far_step")) continue;

      arm_step(1'b0, 34, 400_000_000);
      while (step_pending) @(negedge clk);
      latest = 0;
      foreach (step_n[m]) if (step_n[m] > latest) latest = step_n[m];
      run_until(latest + 64'd10_000);
      swaps++;
      far_steps++;
    end
    gate_check = 1'b0;

    $display("dense run: %0d port gate changes, %0d stream ticks, %0d swaps, %0d steps",
             gate_changes - changes_before, ticks - ticks_before,
             change_done_seen - swaps_before, step_applied);
    if (change_done_seen - swaps_before != swaps)
      $fatal(1, "%0d change events for %0d swaps", change_done_seen - swaps_before, swaps);
    if (step_applied != 4 + far_steps) $fatal(1, "%0d steps applied in all", step_applied);
  endtask

  // Change times on and next to an entry start
  int edge_shift[NumLists];
  longint edge_ccts[$];
  int edge_exact = 0;
  int edge_main_same = 0;
  int edge_adv_same = 0;

  // Entries of 125 ns, entry hold_at moved by shift ns and the cycle cut by
  // the cycle time; a port holds at hold_at and releases at 0 and after it
  function automatic Sched edge_list(int l, int len, int hold_at, int shift, longint ct,
                                     longint ha);
    int port_st[8] = '{8'hC3, 8'h0F, 8'hF0, 8'h3C, 8'h5A, 8'hA5, 8'h69, 8'h96};
    int stream_st[8] = '{5'h01, 5'h1A, 5'h0C, 5'h17, 5'h05, 5'h1E, 5'h08, 5'h13};
    Sched s = new;
    bit port = l < NUM_NET_PORTS;
    s.len = len;
    s.op  = new[len];
    s.st  = new[len];
    s.iv  = new[len];
    for (int i = 0; i < len; i++) begin
      s.iv[i] = 125;
      if (i == hold_at - 1) s.iv[i] += longint'(shift);
      if (i == hold_at) s.iv[i] -= longint'(shift);
      s.st[i] = port ? port_st[i%8] : stream_st[i%8];
      s.op[i] = !port ? OpSet : i == hold_at ? OpHold : i == 0 || i == hold_at + 1 ? OpRelease :
          OpSet;
    end
    s.ct  = ct;
    s.ext = 0;
    s.ha  = port ? ha : 0;
    return s;
  endfunction

  // Clock in which a time after now falls due, counted from now
  function automatic longint due_clock(longint t, longint exact_now);
    longint gap = t * 65536 - exact_now;
    return gap <= 0 ? 0 : (gap + IncFrac - 1) / IncFrac;
  endfunction

  // Loads s on list l with its change time offset ns after the start of the
  // running list's hold entry, in a cycle where that start is phase mod 25 ns.
  // A rolled change has its base 1,000 cycles in the past.
  task automatic edge_swap(int l, int hold_at, longint offset, bit rolled, int phase, Sched s);
    ListModel m = models[l];
    Sched old = m.segs[m.segs.size()-1];
    longint entry_off = 0;
    longint earliest;
    longint entry_start;
    longint cct;
    longint got;
    longint t_req;
    longint exact_now;
    for (int i = 0; i < hold_at; i++) entry_off += old.iv[i];
    earliest = lin_of(time_out) + Lead + s.ha + 64'd3000;
    entry_start = old.cct + entry_off +
        (earliest - offset - entry_off - old.cct + old.ct - 1) / old.ct * old.ct;
    while (entry_start % 25 != longint'(phase)) entry_start += old.ct;
    cct = entry_start + offset;
    s.base = rolled ? cct - 64'd1000 * s.ct : cct;
    load_list(l, s);

    // The engine samples the time within 700 ns of the request
    if (rolled) begin
      do @(negedge clk); while (lin_of(time_out) + Lead + s.ha <= cct - s.ct);
    end
    if (lin_of(time_out) + Lead + s.ha + 64'd700 > cct)
      $fatal(1, "list %0d: request too late for a change at %0d", l, cct);

    exact_now = exact_of(time_out);
    if (offset == 0) edge_exact++;
    if (due_clock(cct, exact_now) == due_clock(entry_start, exact_now)) edge_main_same++;
    if (l < NUM_NET_PORTS && due_clock(cct - s.ha, exact_now) ==
        due_clock(entry_start - old.ha, exact_now))
      edge_adv_same++;
    request_change(l, t_req);
    expect_change(l, s, cct, t_req);
    read_change_time(l, got);
    if (got != cct) $fatal(1, "list %0d change time %0d, expected %0d", l, got, cct);
    edge_ccts.push_back(cct);
  endtask

  // Latest pending change time of the lists
  function automatic longint last_change(int lists[16]);
    longint latest = 0;
    foreach (lists[k]) if (models[lists[k]].pend_to > latest) latest = models[lists[k]].pend_to;
    return latest;
  endfunction

  task automatic edge_step(bit neg, longint ns, int lists[16]);
    longint exact_now;
    longint latest = 0;
    arm_step(neg, 0, ns);
    while (step_pending) @(negedge clk);
    exact_now = exact_of(time_out);
    foreach (lists[k]) begin
      int l = lists[k];
      longint restart = step_n[l];
      longint entry_start = restart + longint'(edge_shift[l]);
      if (edge_shift[l] == 0) edge_exact++;
      if (due_clock(restart, exact_now) == due_clock(entry_start, exact_now)) edge_main_same++;
      if (restart > latest) latest = restart;
    end
    run_until(latest + 64'd10_000);
  endtask

  // Every port and eight stream gates swap twice with change times on, just
  // before and just after the start of a hold entry, and then two steps
  // restart them on or next to it. The second swap also cuts the last entry
  // of the old list by 1 or 2 ns by the cycle time.
  task automatic edge_run();
    int lists[16] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 24, 25, 40, 41, 56, 71};
    longint port_first[8] = '{0, 0, -1, -3, 1, 3, -4, 30};
    longint port_second[8] = '{0, 0, -1, 60, 1, -3, 122, -30};
    longint stream_first[8] = '{0, 0, -1, -3, 1, 3, -4, 2};
    longint stream_second[8] = '{0, 0, -1, 60, 1, -3, 122, -2};
    int second_phase[8] = '{0, 0, 0, 0, 1, 0, 0, 0};
    int step_shift[8] = '{0, 0, 1, 3, -1, -3, 4, 2};
    longint base;
    longint t_req;
    int swaps_before;
    int steps_before;
    int changes;

    edge_ccts.delete();

    // Fresh start at 4,000 s, so every clock falls on 0, 3, 6 ... 21 mod 25 ns
    fresh_start(48'd4000, 64'd800_000);
    swaps_before = change_done_seen;
    steps_before = step_applied;

    // Hold entry at 250 ns of a 500 ns cycle on every list
    base = (lin_of(time_out) / 1000 + 60) * 1000;
    foreach (lists[k]) begin
      Sched s = edge_list(lists[k], 4, 2, 0, 500, 50);
      s.base = base;
      load_list(lists[k], s);
      request_change(lists[k], t_req);
      expect_change(lists[k], s, base, t_req);
    end
    run_until(base + 64'd5000);

    // First swap, to lists whose last entry holds and is cut by 1 or 2 ns
    foreach (lists[k]) begin
      int l = lists[k];
      int c = k % 8;
      bit port = l < NUM_NET_PORTS;
      Sched s;
      if (c == 1) s = edge_list(l, 8, 7, 0, 998, 50);
      else s = edge_list(l, 4, 3, 0, c == 0 || c % 2 == 1 ? 499 : 498, l == 7 ? 80 : 50);
      edge_swap(l, 2, port ? port_first[c] : stream_first[c], c == 1, 0, s);
    end
    run_until(last_change(lists) + 64'd5000);

    // Second swap, to lists that the steps restart next to their hold entry
    foreach (lists[k]) begin
      int l = lists[k];
      int c = k % 8;
      bit port = l < NUM_NET_PORTS;
      Sched s;
      if (c == 1) s = edge_list(l, 8, 2, 0, 1000, 50);
      else s = edge_list(l, 4, 2, step_shift[c], 500, 50);
      edge_swap(l, c == 1 ? 7 : 3, port ? port_second[c] : stream_second[c], c == 1,
                second_phase[c], s);
      edge_shift[l] = c == 1 ? 0 : step_shift[c];
    end
    run_until(last_change(lists) + 64'd5000);

    // Steps of 750 mod 1,000 ns move each hold entry onto its list's restart
    edge_step(1'b0, 64'd1_234_750, lists);
    edge_step(1'b1, 64'd777_250, lists);
    gate_check = 1'b0;

    // One event for the first start, then one for each clock with a swap
    changes = edge_ccts.unique().size() + 1;
    $display("edge run: %0d swaps, %0d steps, %0d changes on an entry start, %0d in its clock, %0d in its look-ahead clock",
             change_done_seen - swaps_before, step_applied - steps_before, edge_exact,
             edge_main_same, edge_adv_same);
    if (change_done_seen - swaps_before != changes)
      $fatal(1, "%0d change events for %0d swaps", change_done_seen - swaps_before, changes);
    if (step_applied - steps_before != 2) $fatal(1, "edge run steps not applied");
  endtask
endmodule
