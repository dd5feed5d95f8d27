// Functional coverage of the top-level testbench, built by make coverage only

`ifdef BJ_TB_COVER

package bj_tb_cover_pkg;
  import bj_pkg::*;
  import bj_tb_pkg::*;

  // Cut-through conditions, the refusing ones first and then those that leave the outcome open
  typedef enum int {
    CT_COND_NONE,
    CT_COND_SIDE,
    CT_COND_OFF_IN,
    CT_COND_PSFP,
    CT_COND_HOST,
    CT_COND_OFF_OUT,
    CT_COND_PREEMPT,
    CT_COND_FASTER,
    CT_COND_PENDING,
    CT_COND_BUSY,
    CT_COND_GATE,
    CT_OPEN_PENDING,
    CT_OPEN_BUSY,
    CT_OPEN_IDLE,
    CT_OPEN_GATE,
    CT_OPEN_LATE,
    CT_OPEN_LINK,
    CT_OPEN_CLOSE,
    CT_COND_OTHER
  } ct_cond_e;

  typedef enum int {
    EDIT_UNTAGGED_KEPT,
    EDIT_PUSH,
    EDIT_PRIORITY_POP,
    EDIT_VID_REPLACE,
    EDIT_VID_POP,
    EDIT_VID_KEPT,
    EDIT_PAD,
    EDIT_YELLOW,
    EDIT_HOST_KEPT
  } edit_e;

  // Stomp causes: the receive error index, or MAX_SDU
  localparam int STOMP_MAX_SDU = 5;

  function automatic bit contains(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
    if (text.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  function automatic ct_cond_e cond_of(bj_ct_frame fr);
    string why;
    why = fr.reason;
    if (fr.pred == CT_CUT) return CT_COND_NONE;
    if (fr.pred == CT_STORED) begin
      if (contains(why, "not on an express")) return CT_COND_SIDE;
      if (contains(why, "disabled at the ingress")) return CT_COND_OFF_IN;
      if (contains(why, "metered")) return CT_COND_PSFP;
      if (contains(why, $sformatf("disabled at egress %0d", MGMT_PORT))) return CT_COND_HOST;
      if (contains(why, "disabled at egress")) return CT_COND_OFF_OUT;
      if (contains(why, "preemptable at egress")) return CT_COND_PREEMPT;
      if (contains(why, "faster than ingress")) return CT_COND_FASTER;
      if (contains(why, "awaits commit")) return CT_COND_PENDING;
      if (contains(why, "busy with id")) return CT_COND_BUSY;
      if (contains(why, "closes in")) return CT_COND_GATE;
      return CT_COND_OTHER;
    end
    if (contains(why, "may await commit")) return CT_OPEN_PENDING;
    if (contains(why, "may be busy")) return CT_OPEN_BUSY;
    if (contains(why, "went idle")) return CT_OPEN_IDLE;
    if (contains(why, "near its close")) return CT_OPEN_GATE;
    if (contains(why, "one beat per cycle")) return CT_OPEN_LATE;
    if (contains(why, "may be linked")) return CT_OPEN_LINK;
    if (contains(why, "decided close to")) return CT_OPEN_CLOSE;
    return CT_COND_OTHER;
  endfunction

  // Events from the reference model, taken by the coverage module every cycle
  class bj_cover_observer extends bj_observer;
    int refused_alone[$];
    int refused[$];
    int edits[$];
    int cut_pairs[$];
    int stomps[$];
    int open_outcomes[$];
    int stomp_kind[int];

    // Static conditions, each worked out on its own from the registers
    function int static_refusals(bj_frame f, int tclass, logic [8:0] dest, int filter,
                                 output ct_cond_e only);
      bit fails[CT_COND_OTHER+1];
      int p;
      p = f.port;
      fails[CT_COND_SIDE] = p >= NUM_NET_PORTS || f.side != SIDE_EXP;
      fails[CT_COND_OFF_IN] = p < NUM_NET_PORTS && !ct.ct_enabled(p);
      fails[CT_COND_PSFP] = filter >= 0 && model.psfp_ct_hold(filter);
      fails[CT_COND_HOST] = dest[MGMT_PORT];
      for (int q = 0; q < NUM_NET_PORTS; q++) begin
        if (!dest[q]) continue;
        if (!ct.ct_enabled(q)) fails[CT_COND_OFF_OUT] = 1;
        if (model.class_preempt(q, tclass)) fails[CT_COND_PREEMPT] = 1;
        if (p < NUM_NET_PORTS && model.port_speed(q) > model.port_speed(p))
          fails[CT_COND_FASTER] = 1;
      end
      static_refusals = 0;
      only = CT_COND_NONE;
      for (int c = CT_COND_SIDE; c <= CT_COND_FASTER; c++)
      if (fails[c]) begin
        static_refusals++;
        only = ct_cond_e'(c);
      end
    endfunction

    virtual function void frame_decided(bj_frame f, int tclass, logic [8:0] dest, int filter,
                                        int err, bj_ct_frame fr);
      ct_cond_e cond;
      ct_cond_e only;
      int count;
      if (fr == null) return;
      cond  = cond_of(fr);
      count = static_refusals(f, tclass, dest, filter, only);
      if (fr.pred == CT_STORED) begin
        refused.push_back(cond);
        // The model stops at the first dynamic refusal, so alone means every static one passed
        if ((count == 1 && only == cond) || (count == 0 && cond >= CT_COND_PENDING))
          refused_alone.push_back(cond);
      end
      if (fr.stomp && f.id >= 0) stomp_kind[f.id] = (err >= 0) ? err : STOMP_MAX_SDU;
    endfunction

    virtual function void copy_predicted(bj_expect e, octets_t received, bit kept);
      int kind;
      bit tagged_out;
      if (kept) begin
        edits.push_back(EDIT_HOST_KEPT);
        return;
      end
      kind = 0;
      if (is_tagged(received)) kind = ({received[14][3:0], received[15]} == 0) ? 1 : 2;
      tagged_out = is_tagged(e.data);
      case ({
        kind[1:0], tagged_out
      })
        3'b000:  edits.push_back(EDIT_UNTAGGED_KEPT);
        3'b001:  edits.push_back(EDIT_PUSH);
        3'b010:  edits.push_back(EDIT_PRIORITY_POP);
        3'b011:  edits.push_back(EDIT_VID_REPLACE);
        3'b100:  edits.push_back(EDIT_VID_POP);
        default: edits.push_back(EDIT_VID_KEPT);
      endcase
      if (kind != 0 && !tagged_out && e.data.size() > received.size() - 4)
        edits.push_back(EDIT_PAD);
      if (tagged_out && e.data[14][4] && !(kind != 0 && received[14][4]))
        edits.push_back(EDIT_YELLOW);
    endfunction

    virtual function void copy_left(bj_expect e, int egress, int side);
      bj_ct_frame fr;
      bit cut;
      fr = e.ct;
      if (fr == null || egress >= NUM_NET_PORTS) return;
      cut = ct.copy_cut(e.id, egress);
      if (cut) cut_pairs.push_back(fr.in_speed * 4 + model.port_speed(egress));
      if (e.stomp && stomp_kind.exists(e.id)) stomps.push_back(stomp_kind[e.id] * 2 + cut);
      if (fr.pred == CT_EITHER) open_outcomes.push_back(cond_of(fr) * 2 + cut);
    endfunction
  endclass
endpackage

module bj_tb_cover
  import bj_pkg::*;
  import bj_tb_pkg::*;
  import bj_tb_cover_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic [NUM_NET_PORTS-1:0]                hold_req_i,
    input logic [NUM_NET_PORTS-1:0]                preempt_active_i,
    input logic [NUM_NET_PORTS-1:0][NUM_SIDES-1:0] tx_tvalid_i,
    input logic [  AXIL_ADDR_W-1:0]                awaddr_i,
    input logic                                    awvalid_i,
    input logic                                    awready_i,
    input logic [             31:0]                wdata_i,
    input logic                                    wvalid_i,
    input logic                                    wready_i,
    input logic [  AXIL_ADDR_W-1:0]                araddr_i,
    input logic                                    arvalid_i,
    input logic                                    arready_i,
    input logic [             31:0]                rdata_i,
    input logic                                    rvalid_i,
    input logic                                    rready_i
);

  localparam int GATE_PORT_BASE = 16'h2000;
  localparam int GATE_PORT_STRIDE = 16'h80;
  localparam int GATE_ENGINE_STATUS = 16'h2404;
  localparam int SWAP_EDGE_NS = 8;
  localparam int PAIR_TIMEOUT = 50_000;

  typedef enum int {
    HOLD_START,
    HOLD_SWAP,
    HOLD_STEP_ARMED,
    HOLD_STEP_APPLIED,
    HOLD_STEP_RESTART,
    HOLD_STOP
  } hold_event_e;

  bj_cover_observer obs;

  initial begin
    obs = new();
    observer = obs;
  end

  // Sampled values
  int cond;
  int edit;
  int pair;
  int stomp_cause;
  bit stomp_cut;
  int drop_cause;
  int rx_error;
  int gate_op;
  int hold_event;
  bit hold_before;
  bit hold_after;
  bit same_egress;
  bit swap_mid_cycle;
  bit swap_base_past;
  bit inactive_hold;
  bit inactive_pre_on_wire;
  bit open_cut;

  covergroup cg_ct_refused_alone;
    cp_cond: coverpoint cond {
      bins side = {CT_COND_SIDE};
      bins disabled_ingress = {CT_COND_OFF_IN};
      bins psfp = {CT_COND_PSFP};
      bins host_copy = {CT_COND_HOST};
      bins disabled_egress = {CT_COND_OFF_OUT};
      bins preemptable = {CT_COND_PREEMPT};
      bins faster_egress = {CT_COND_FASTER};
      bins pending = {CT_COND_PENDING};
      bins egress_busy = {CT_COND_BUSY};
      bins gate_closes = {CT_COND_GATE};
    }
  endgroup

  covergroup cg_ct_refused;
    cp_cond: coverpoint cond {
      bins side = {CT_COND_SIDE};
      bins disabled_ingress = {CT_COND_OFF_IN};
      bins psfp = {CT_COND_PSFP};
      bins host_copy = {CT_COND_HOST};
      bins disabled_egress = {CT_COND_OFF_OUT};
      bins preemptable = {CT_COND_PREEMPT};
      bins faster_egress = {CT_COND_FASTER};
      bins pending = {CT_COND_PENDING};
      bins egress_busy = {CT_COND_BUSY};
      bins gate_closes = {CT_COND_GATE};
      bins other = {CT_COND_OTHER};
    }
  endgroup

  // Conditions the model can't settle, with what the switch then did
  covergroup cg_ct_open;
    cp_cond: coverpoint cond {
      bins pending = {CT_OPEN_PENDING};
      bins egress_busy = {CT_OPEN_BUSY};
      bins egress_went_idle = {CT_OPEN_IDLE};
      bins gate_near_close = {CT_OPEN_GATE};
      bins ring_late = {CT_OPEN_LATE};
      bins queued_link = {CT_OPEN_LINK};
      bins close_decisions = {CT_OPEN_CLOSE};
    }
    cp_cut: coverpoint open_cut {bins stored = {0}; bins cut = {1};}
    x_cond_cut: cross cp_cond, cp_cut;
  endgroup

  covergroup cg_ct_speed_pair;
    cp_pair: coverpoint pair {
      bins from_25_to_25 = {15};
      bins from_25_to_10 = {14};
      bins from_25_to_2g5 = {13};
      bins from_25_to_1 = {12};
      bins from_10_to_10 = {10};
      bins from_10_to_2g5 = {9};
      bins from_10_to_1 = {8};
      bins from_2g5_to_2g5 = {5};
      bins from_2g5_to_1 = {4};
      bins from_1_to_1 = {0};
    }
  endgroup

  // Stomped copies by cause, and whether transmit had started before the frame ended
  covergroup cg_ct_stomp;
    cp_cause: coverpoint stomp_cause {
      bins tuser = {ERR_IDX_TUSER};
      bins fcs = {ERR_IDX_FCS};
      bins runt = {ERR_IDX_RUNT};
      bins oversize = {ERR_IDX_OVERSIZE};
      bins max_sdu = {STOMP_MAX_SDU};
    }
    cp_cut: coverpoint stomp_cut {bins cut = {1};}
    x_cause_cut: cross cp_cause, cp_cut;
  endgroup

  covergroup cg_edit;
    cp_edit: coverpoint edit {
      bins untagged_kept = {EDIT_UNTAGGED_KEPT};
      bins tag_pushed = {EDIT_PUSH};
      bins priority_tag_popped = {EDIT_PRIORITY_POP};
      bins vid_replaced = {EDIT_VID_REPLACE};
      bins vid_tag_popped = {EDIT_VID_POP};
      bins vid_tagged_kept = {EDIT_VID_KEPT};
      bins padded_after_pop = {EDIT_PAD};
      bins yellow_marked = {EDIT_YELLOW};
      bins host_or_trap_kept = {EDIT_HOST_KEPT};
    }
  endgroup

  covergroup cg_drop;
    cp_cause: coverpoint drop_cause {
      bins rx_error = {DROP_RX_ERROR};
      bins admission = {DROP_ADMISSION};
      bins commit_full = {DROP_COMMIT_FULL};
      bins port_down = {DROP_PORT_DOWN};
      bins vlan = {DROP_VLAN};
      bins no_dest = {DROP_NO_DEST};
      bins stream_gate = {DROP_STREAM_GATE};
      bins max_sdu = {DROP_MAX_SDU};
      bins meter = {DROP_METER};
      bins queue = {DROP_QUEUE};
      bins short_frame = {DROP_SHORT};
    }
  endgroup

  // Causes that the switch's own COMMIT_COUNT showed above zero when read
  covergroup cg_drop_counted;
    cp_cause: coverpoint drop_cause {
      bins rx_error = {DROP_RX_ERROR};
      bins admission = {DROP_ADMISSION};
      bins commit_full = {DROP_COMMIT_FULL};
      bins port_down = {DROP_PORT_DOWN};
      bins vlan = {DROP_VLAN};
      bins no_dest = {DROP_NO_DEST};
      bins stream_gate = {DROP_STREAM_GATE};
      bins max_sdu = {DROP_MAX_SDU};
      bins meter = {DROP_METER};
      bins queue = {DROP_QUEUE};
      bins short_frame = {DROP_SHORT};
    }
  endgroup

  covergroup cg_rx_error;
    cp_error: coverpoint rx_error {
      bins tuser = {ERR_IDX_TUSER};
      bins fcs = {ERR_IDX_FCS};
      bins runt = {ERR_IDX_RUNT};
      bins oversize = {ERR_IDX_OVERSIZE};
      bins truncated = {ERR_IDX_TRUNC};
    }
  endgroup

  covergroup cg_gate_op;
    cp_op: coverpoint gate_op {
      bins set_gate_states = {GATE_OP_SET};
      bins set_and_hold = {GATE_OP_HOLD};
      bins set_and_release = {GATE_OP_RELEASE};
    }
  endgroup

  // Hold just before and two cycles after each list event of a port
  covergroup cg_hold;
    cp_event: coverpoint hold_event {
      bins start = {HOLD_START};
      bins swap = {HOLD_SWAP};
      bins step_armed = {HOLD_STEP_ARMED};
      bins step_applied = {HOLD_STEP_APPLIED};
      bins step_restart = {HOLD_STEP_RESTART};
      bins stop = {HOLD_STOP};
    }
    cp_before: coverpoint hold_before {bins low = {0}; bins high = {1};}
    cp_after: coverpoint hold_after {bins low = {0}; bins high = {1};}
    x_event_before: cross cp_event, cp_before;
    x_event_after: cross cp_event, cp_after;
  endgroup

  // Corner cases of the requirements, each with its near misses
  covergroup cg_corner_suspended;
    cp_same_egress: coverpoint same_egress {bins other_egress = {0}; bins same_egress = {1};}
  endgroup

  covergroup cg_corner_swap;
    cp_mid_cycle: coverpoint swap_mid_cycle {bins at_boundary = {0}; bins mid_cycle = {1};}
    cp_base_past: coverpoint swap_base_past {bins base_ahead = {0}; bins base_past = {1};}
    x_mid_past: cross cp_mid_cycle, cp_base_past;
  endgroup

  covergroup cg_corner_fcs_after_start;
    cp_cut: coverpoint stomp_cut {bins stored = {0}; bins transmit_started = {1};}
  endgroup

  covergroup cg_corner_inactive;
    cp_hold: coverpoint inactive_hold {bins hold_low = {0}; bins hold_high = {1};}
    cp_pre: coverpoint inactive_pre_on_wire {bins wire_idle = {0}; bins preemptable_on_wire = {1};}
    x_hold_pre: cross cp_hold, cp_pre;
  endgroup

  cg_ct_refused_alone cov_ct_refused_alone = new();
  cg_ct_refused cov_ct_refused = new();
  cg_ct_open cov_ct_open = new();
  cg_ct_speed_pair cov_ct_speed_pair = new();
  cg_ct_stomp cov_ct_stomp = new();
  cg_edit cov_edit = new();
  cg_drop cov_drop = new();
  cg_drop_counted cov_drop_counted = new();
  cg_rx_error cov_rx_error = new();
  cg_gate_op cov_gate_op = new();
  cg_hold cov_hold = new();
  cg_corner_suspended cov_corner_suspended = new();
  cg_corner_swap cov_corner_swap = new();
  cg_corner_fcs_after_start cov_corner_fcs_after_start = new();
  cg_corner_inactive cov_corner_inactive = new();

  // Model events
  always @(posedge clk_i) begin
    while (obs.refused_alone.size() != 0) begin
      cond = obs.refused_alone.pop_front();
      cov_ct_refused_alone.sample();
    end
    while (obs.refused.size() != 0) begin
      cond = obs.refused.pop_front();
      cov_ct_refused.sample();
    end
    while (obs.open_outcomes.size() != 0) begin
      int code;
      code = obs.open_outcomes.pop_front();
      cond = code / 2;
      open_cut = code[0];
      cov_ct_open.sample();
    end
    while (obs.cut_pairs.size() != 0) begin
      pair = obs.cut_pairs.pop_front();
      cov_ct_speed_pair.sample();
    end
    while (obs.stomps.size() != 0) begin
      int code;
      code = obs.stomps.pop_front();
      stomp_cause = code / 2;
      stomp_cut = code[0];
      cov_ct_stomp.sample();
      if (stomp_cause == ERR_IDX_FCS) cov_corner_fcs_after_start.sample();
    end
    while (obs.edits.size() != 0) begin
      edit = obs.edits.pop_front();
      cov_edit.sample();
    end
  end

  // Drop and error counts of the model, sampled as they rise
  int unsigned commit_seen[NUM_DROP_CAUSES];
  int unsigned rx_drop_seen[NUM_PORTS][4];
  int unsigned rx_err_seen[NUM_PORTS][5];
  localparam int RX_DROP_CAUSE[4] = '{DROP_ADMISSION, DROP_COMMIT_FULL, DROP_PORT_DOWN, DROP_SHORT};

  always @(posedge clk_i) begin
    if (model != null) begin
      for (int d = 1; d < NUM_DROP_CAUSES; d++) begin
        if (model.commit[d] > commit_seen[d]) begin
          drop_cause = d;
          cov_drop.sample();
        end
        commit_seen[d] = model.commit[d];
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < 4; i++) begin
          if (model.rx_drop[p][i] > rx_drop_seen[p][i]) begin
            drop_cause = RX_DROP_CAUSE[i];
            cov_drop.sample();
          end
          rx_drop_seen[p][i] = model.rx_drop[p][i];
        end
        for (int i = 0; i < 5; i++) begin
          if (model.rx_err[p][i] > rx_err_seen[p][i]) begin
            rx_error = i;
            cov_rx_error.sample();
          end
          rx_err_seen[p][i] = model.rx_err[p][i];
        end
      end
    end
  end

  // Register accesses at the AXI4-Lite port
  logic [AXIL_ADDR_W-1:0] write_addr_q[$];
  logic [31:0] write_data_q[$];
  logic [AXIL_ADDR_W-1:0] read_addr_q[$];
  longint base_sec[NUM_NET_PORTS];
  longint base_ns[NUM_NET_PORTS];
  bit request_past[NUM_NET_PORTS];
  bit request_known[NUM_NET_PORTS];
  bit step_since[NUM_NET_PORTS];
  bit step_armed;

  function automatic longint now_ns();
    bj_time_value t;
    t = model.tm.at(cycle);
    return t.sec * NS_PER_SECOND + longint'(t.ns());
  endfunction

  function automatic bit list_running(int p);
    bj_gate_phase ph;
    int k;
    if (gates == null || !gates.watched[p]) return 0;
    ph = gates.phase_of(p, cycle, k);
    return ph != null && ph.running;
  endfunction

  // Pending hold samples, taken two cycles after their event
  int pending_event[$];
  int pending_port[$];
  bit pending_before[$];
  longint pending_at[$];
  logic [NUM_NET_PORTS-1:0] hold_q;

  function automatic void hold_sample(int p, hold_event_e ev);
    pending_event.push_back(ev);
    pending_port.push_back(p);
    pending_before.push_back(hold_q[p]);
    pending_at.push_back(cycle + 2);
  endfunction

  function automatic void register_write(int addr, logic [31:0] data);
    if (addr >= GATE_PORT_BASE && addr < GATE_PORT_BASE + GATE_PORT_STRIDE * NUM_NET_PORTS) begin
      int p;
      int off;
      p   = (addr - GATE_PORT_BASE) / GATE_PORT_STRIDE;
      off = (addr - GATE_PORT_BASE) % GATE_PORT_STRIDE;
      case (off)
        'h00:
        if (data[1] && data[0] && model.tm.known) begin
          request_past[p]  = base_sec[p] * NS_PER_SECOND + base_ns[p] < now_ns();
          request_known[p] = 1;
        end
        'h14: base_ns[p] = data;
        'h18: base_sec[p][31:0] = data;
        'h1C: base_sec[p][47:32] = data[15:0];
        default: ;
      endcase
    end
    if (addr == REG_TIME_CTRL && data[2] && !data[1]) begin
      for (int p = 0; p < NUM_NET_PORTS; p++)
      if (list_running(p)) begin
        hold_sample(p, HOLD_STEP_ARMED);
        step_since[p] = 1;
      end
      step_armed = 1;
    end
  endfunction

  function automatic void register_read(int addr, logic [31:0] data);
    if (addr >= REG_COMMIT_COUNT && addr < REG_COMMIT_COUNT + 4 * NUM_DROP_CAUSES &&
        addr % 4 == 0 && addr != REG_COMMIT_COUNT && data != 0) begin
      drop_cause = (addr - REG_COMMIT_COUNT) / 4;
      cov_drop_counted.sample();
    end
    if (addr == GATE_ENGINE_STATUS && step_armed && !data[0]) begin
      step_armed = 0;
      for (int p = 0; p < NUM_NET_PORTS; p++)
      if (list_running(p)) hold_sample(p, HOLD_STEP_APPLIED);
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      write_addr_q.delete();
      write_data_q.delete();
      read_addr_q.delete();
      step_armed = 0;
    end else begin
      if (awvalid_i && awready_i) write_addr_q.push_back(awaddr_i);
      if (wvalid_i && wready_i) write_data_q.push_back(wdata_i);
      while (write_addr_q.size() != 0 && write_data_q.size() != 0)
      register_write(int'(write_addr_q.pop_front()), write_data_q.pop_front());
      if (arvalid_i && arready_i) read_addr_q.push_back(araddr_i);
      if (rvalid_i && rready_i && read_addr_q.size() != 0)
        register_read(int'(read_addr_q.pop_front()), rdata_i);
    end
  end

  // Gate lists of the model: entries as they start, swaps, restarts and stops
  bj_gate_model gates_seen;
  int phase_seen[NUM_NET_PORTS];
  int entry_seen[NUM_NET_PORTS];

  always @(posedge clk_i) begin
    if (gates != gates_seen) begin
      gates_seen = gates;
      foreach (phase_seen[p]) begin
        phase_seen[p] = -1;
        entry_seen[p] = -1;
      end
    end
    if (gates != null && model != null && model.tm.known && rst_ni) begin
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        bj_gate_phase ph;
        int k;
        if (!gates.watched[p]) continue;
        ph = gates.phase_of(p, cycle, k);
        if (ph == null) continue;
        // A phase that the test adds after its first cycle has passed gives no hold sample
        if (k != phase_seen[p]) begin
          bj_gate_phase old;
          bit on_time;
          old = (phase_seen[p] >= 0) ? gates.phases[p][phase_seen[p]] : null;
          on_time = cycle - ph.from_cycle <= 1;
          if (ph.running && (old == null || !old.running)) begin
            if (on_time) hold_sample(p, HOLD_START);
          end else if (ph.running && step_since[p]) begin
            if (on_time) hold_sample(p, HOLD_STEP_RESTART);
          end else if (ph.running) begin
            longint offset;
            if (on_time) hold_sample(p, HOLD_SWAP);
            offset = gates.offset_in_cycle(old, gates.now_ns(ph.from_cycle) - old.shift);
            if (request_known[p]) begin
              swap_mid_cycle = offset > SWAP_EDGE_NS && old.list.cycle_time - offset > SWAP_EDGE_NS;
              swap_base_past = request_past[p];
              cov_corner_swap.sample();
            end
          end else if (old != null && old.running && on_time) begin
            hold_sample(p, HOLD_STOP);
          end
          if (ph.running) step_since[p] = 0;
          phase_seen[p] = k;
          entry_seen[p] = -1;
        end
        if (ph.running) begin
          int entry;
          entry = gates.entry_at(ph, now_ns() - ph.shift);
          if (entry != entry_seen[p]) begin
            gate_op = ph.list.op[entry];
            cov_gate_op.sample();
            entry_seen[p] = entry;
          end
        end
      end
    end

    while (pending_at.size() != 0 && pending_at[0] <= cycle) begin
      hold_event  = pending_event.pop_front();
      hold_before = pending_before.pop_front();
      hold_after  = hold_req_i[pending_port.pop_front()];
      void'(pending_at.pop_front());
      cov_hold.sample();
    end
    hold_q = hold_req_i;
  end

  // Receive and transmit wires of the MAC models
  int pair_express[$];
  int pair_suspended[$];
  longint pair_at[$];
  int express_seen[NUM_NET_PORTS];
  logic [NUM_NET_PORTS-1:0] preempt_active_q;

  for (genvar g = 0; g < NUM_NET_PORTS; g++) begin : g_port
    always @(posedge clk_i) begin
      bj_frame active;
      bj_frame suspended;
      active = tb_top.g_port[g].u_rx_mac.active;
      suspended = tb_top.g_port[g].u_rx_mac.suspended;
      if (active != null && suspended != null && tb_top.g_port[g].u_rx_mac.active_side == SIDE_EXP &&
          active.id >= 0 && suspended.id >= 0 && active.id != express_seen[g]) begin
        express_seen[g] = active.id;
        pair_express.push_back(active.id);
        pair_suspended.push_back(suspended.id);
        pair_at.push_back(cycle);
      end

      if (preempt_active_q[g] && !preempt_active_i[g]) begin
        inactive_hold = hold_req_i[g];
        inactive_pre_on_wire = tb_top.g_port[g].u_tx_mac.pre_suspended ||
            (tb_top.g_port[g].u_tx_mac.active != null &&
             tb_top.g_port[g].u_tx_mac.active_side == SIDE_PRE);
        cov_corner_inactive.sample();
      end
      preempt_active_q[g] <= preempt_active_i[g];
    end
  end

  // A pair is settled once the model has the destinations of both frames
  always @(posedge clk_i) begin
    int count;
    count = pair_at.size();
    for (int i = 0; i < count; i++) begin
      int e;
      int s;
      longint at;
      e  = pair_express.pop_front();
      s  = pair_suspended.pop_front();
      at = pair_at.pop_front();
      if (ct != null && ct.frames.exists(e) && ct.frames.exists(s)) begin
        same_egress = (ct.frames[e].dest & ct.frames[s].dest) != 0;
        cov_corner_suspended.sample();
      end else if (cycle - at < PAIR_TIMEOUT) begin
        pair_express.push_back(e);
        pair_suspended.push_back(s);
        pair_at.push_back(at);
      end
    end
  end

endmodule

bind tb_top bj_tb_cover u_cover (
    .clk_i           (clk),
    .rst_ni          (dut_rst_n),
    .hold_req_i      (hold_req),
    .preempt_active_i(preempt_active_q),
    .tx_tvalid_i     (tx_tvalid),
    .awaddr_i        (awaddr),
    .awvalid_i       (awvalid),
    .awready_i       (awready),
    .wdata_i         (wdata),
    .wvalid_i        (wvalid),
    .wready_i        (wready),
    .araddr_i        (araddr),
    .arvalid_i       (arvalid),
    .arready_i       (arready),
    .rdata_i         (rdata),
    .rvalid_i        (rvalid),
    .rready_i        (rready)
);

`endif
