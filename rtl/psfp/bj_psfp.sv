// Per-stream filtering and policing. Headers are identified while they pass
// the forwarding pipeline, and their filter and gate state join the result in
// its last stage. At commit every frame goes through a fixed pipeline of
// POLICE_LAT cycles that applies the maximum SDU, the gate closures and octet
// limit, and the flow meter, and returns the drop cause to commit.

`include "bj_assert.svh"

module bj_psfp
  import bj_pkg::*;
  import bj_psfp_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    output logic                            init_done_o,
    // Header lookup from the forwarding pipeline, result six cycles later
    input  logic                            look_valid_i,
    input  bj_sid_key_t                     look_key_i,
    input  logic                            look_dei_i,
    output bj_psfp_look_t                   look_o,
    // Stream gate state from the gate engine
    input  bj_sgate_t      [NUM_SGATES-1:0] sgate_i,
    // Policing at commit, answer POLICE_LAT cycles after the request
    input  logic                            pol_valid_i,
    input  bj_police_req_t                  pol_req_i,
    output logic                            pol_hold_o,
    input  logic                            stat_gap_i,
    output logic                            pol_valid_o,
    output bj_drop_e                        pol_drop_o,
    output logic                            pol_yellow_o,
    output bj_psfp_stat_t                   stat_o,
    // Filters and gates whose frames must not cut through
    output logic           [NUM_FILTERS-1:0] ct_filter_hold_o,
    output logic           [ NUM_SGATES-1:0] ct_gate_hold_o,
    // Table bus
    input  logic                            tbl_valid_i,
    output logic                            tbl_ready_o,
    input  bj_tbl_req_t                     tbl_req_i,
    output logic                            tbl_rsp_valid_o,
    output bj_tbl_rsp_t                     tbl_rsp_o,
    // Register region
    input  bj_reg_req_t                     reg_req_i,
    output bj_reg_rsp_t                     reg_rsp_o
);

  localparam int TupleDelay = 5;
  localparam int WildcardLead = 3;

  // Initialization
  logic [METER_W-1:0] init_addr_q;
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_addr_q <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == '1) init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // Table commands
  logic busy_q;
  logic started_q;
  bj_tbl_req_t cmd_q;
  logic accept;
  logic own_target;
  logic cmd_legal;
  logic cmd_write;
  logic sid_cmd;
  logic filter_cmd;
  logic meter_cmd;
  logic bad_cmd;
  logic done;
  logic [TBL_DATA_W-1:0] done_rdata;
  logic rsp_valid_q;
  bj_tbl_rsp_t rsp_q;

  assign own_target = tbl_req_i.target inside {TBL_STREAM_ID, TBL_FILTER, TBL_METER};
  assign tbl_ready_o = init_done_q && !busy_q && own_target;
  assign accept = tbl_valid_i && tbl_ready_o;

  assign cmd_legal = (cmd_q.op == TBL_OP_READ || cmd_q.op == TBL_OP_WRITE) &&
      32'(cmd_q.index) < NUM_STREAM_IDS;
  assign cmd_write = cmd_q.op == TBL_OP_WRITE;
  assign sid_cmd = busy_q && cmd_legal && cmd_q.target == TBL_STREAM_ID;
  assign filter_cmd = busy_q && cmd_legal && cmd_q.target == TBL_FILTER;
  assign meter_cmd = busy_q && cmd_legal && cmd_q.target == TBL_METER;
  assign bad_cmd = busy_q && !cmd_legal;

  // Stream identification
  logic sid_write;
  logic sid_read;
  logic sid_hit_valid;
  logic sid_hit;
  logic [SID_HANDLE_W-1:0] sid_handle;
  bj_sid_entry_t sid_rdata;

  assign sid_write = sid_cmd && !started_q && cmd_write;
  assign sid_read  = sid_cmd && !started_q && !cmd_write;

  bj_psfp_sid u_sid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_i      (!init_done_q),
      .init_addr_i (init_addr_q),
      .look_valid_i(look_valid_i),
      .look_key_i  (look_key_i),
      .hit_valid_o (sid_hit_valid),
      .hit_o       (sid_hit),
      .handle_o    (sid_handle),
      .write_i     (sid_write),
      .read_i      (sid_read),
      .index_i     (cmd_q.index[SID_IDX_W-1:0]),
      .wdata_i     (bj_sid_entry_t'(cmd_q.wdata)),
      .rdata_o     (sid_rdata)
  );

  // Wildcard filters, for headers that no identification entry takes. A
  // header compares the wildcard flags three cycles before it reads the
  // filter table, so a filter write loads the flags first and the table
  // WildcardLead cycles later. A header then sees the old filter or the new
  // one in both places.
  logic filter_flags_write;
  logic [WildcardLead-1:0] filter_lead_q;
  logic filter_write;
  logic wild_hit;
  logic [FILTER_W-1:0] wild_filter;
  bj_filter_entry_t filter_wdata;

  assign filter_flags_write = filter_cmd && cmd_write && !started_q;
  assign filter_write = filter_cmd && cmd_write && filter_lead_q[WildcardLead-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) filter_lead_q <= '0;
    else filter_lead_q <= {filter_lead_q[WildcardLead-2:0], filter_flags_write};
  end

  bj_psfp_wildcard u_wildcard (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .look_valid_i(look_valid_i),
      .look_pcp_i  (look_key_i.pcp),
      .hit_o       (wild_hit),
      .filter_o    (wild_filter),
      .write_i     (filter_flags_write),
      .index_i     (cmd_q.index[FILTER_W-1:0]),
      .enable_i    (filter_wdata.enable),
      .wildcard_i  (filter_wdata.wildcard_en),
      .pcp_i       (filter_wdata.pcp)
  );

  // Stream filters
  bj_filter_entry_t filter_entry;
  logic filter_lookup;
  logic [FILTER_W-1:0] filter_index;
  logic filter_table_cmd;
  logic filter_done;
  logic [FILTER_ENTRY_W-1:0] filter_rdata;

  assign filter_lookup = sid_hit || wild_hit;
  assign filter_index  = sid_hit ? sid_handle : wild_filter;
  assign filter_table_cmd = filter_cmd && (!cmd_write || filter_lead_q[WildcardLead-1]);

  // BLOCKED lives in flops, so the table keeps it zero
  always_comb begin
    filter_wdata = bj_filter_entry_t'(cmd_q.wdata[FILTER_ENTRY_W-1:0]);
    filter_wdata.blocked = 1'b0;
  end

  bj_fwd_index_table #(
      .DEPTH(NUM_FILTERS),
      .WIDTH(FILTER_ENTRY_W)
  ) u_filter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (!init_done_q),
      .init_addr_i  (init_addr_q),
      .lookup_i     (filter_lookup),
      .lookup_addr_i(filter_index),
      .lookup_data_o(filter_entry),
      .cmd_valid_i  (filter_table_cmd),
      .cmd_write_i  (cmd_write),
      .cmd_addr_i   (cmd_q.index[FILTER_W-1:0]),
      .cmd_wdata_i  (filter_wdata),
      .cmd_done_o   (filter_done),
      .cmd_rdata_o  (filter_rdata)
  );

  // Filter and gate of the header
  logic [TupleDelay-1:0] dei_q;
  logic [TupleDelay-1:0][PCP_W-1:0] pcp_q;
  logic filter_hit_q;
  logic filter_wild_q;
  logic [SID_HANDLE_W-1:0] filter_handle_q;
  logic filter_use;
  bj_sgate_t gate_now;
  bj_psfp_look_t look_q;

  always_ff @(posedge clk_i) begin
    dei_q <= {dei_q[TupleDelay-2:0], look_dei_i};
    pcp_q <= {pcp_q[TupleDelay-2:0], look_key_i.pcp};
    filter_handle_q <= filter_index;
    filter_wild_q <= !sid_hit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) filter_hit_q <= 1'b0;
    else filter_hit_q <= filter_lookup;
  end

  // An identified header whose own filter is a wildcard one is not filtered
  assign filter_use = filter_hit_q && filter_entry.enable &&
      (filter_wild_q || !filter_entry.wildcard_en);

  assign gate_now = sgate_i[filter_entry.sgate];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q <= '0;
    end else begin
      look_q.psfp        <= filter_use;
      look_q.filter      <= filter_handle_q;
      look_q.sgate       <= filter_entry.sgate;
      look_q.meter_en    <= filter_entry.meter_en;
      look_q.meter       <= filter_entry.meter;
      look_q.max_sdu     <= filter_entry.max_sdu;
      look_q.dei         <= dei_q[TupleDelay-1];
      look_q.gate_closed <= !gate_now.open;
      look_q.ipv_valid   <= gate_now.ipv_valid;
      look_q.ipv         <= gate_now.ipv;
    end
  end

  assign look_o = look_q;

  // Interval ticks and the oversize block only matter at commit
  logic unused_look;
  assign unused_look = ^{filter_entry.blocked, filter_entry.block_oversize, gate_now.tick};

  // Blocking after an oversize frame (IEEE 802.1Q clause 8.6.5.3). The enable
  // is kept in flops beside the table so that commit can look it up by filter.
  // A frame longer than MAX_SDU of a filter with the enable set blocks the
  // filter, and every later frame of the filter is discarded as oversize until
  // a table write of the filter clears the block. A block set in the cycle of
  // that write stays set.
  logic [NUM_FILTERS-1:0] block_enable_q;
  logic [NUM_FILTERS-1:0] blocked_q;
  logic block_set;
  logic [FILTER_W-1:0] block_filter;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_enable_q <= '0;
      blocked_q <= '0;
    end else begin
      if (filter_write) begin
        block_enable_q[cmd_q.index[FILTER_W-1:0]] <= filter_wdata.block_oversize;
        blocked_q[cmd_q.index[FILTER_W-1:0]] <= 1'b0;
      end
      if (block_set) blocked_q[block_filter] <= 1'b1;
    end
  end

  // A filter that blocks, or may block, after an oversize frame
  logic [NUM_FILTERS-1:0] ct_filter_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ct_filter_hold_q <= '0;
    else ct_filter_hold_q <= block_enable_q | blocked_q;
  end

  assign ct_filter_hold_o = ct_filter_hold_q;

  // Policing stage 1: maximum SDU, then the gate and meter reads
  logic q1_valid_q;
  bj_police_req_t q1_req_q;
  logic q1_sdu_bad;
  logic q1_reach;
  logic q1_touch;

  always_ff @(posedge clk_i) begin
    q1_req_q <= pol_req_i;
  end

  logic q1_oversize;

  assign q1_oversize = q1_req_q.max_sdu != '0 && q1_req_q.len > q1_req_q.max_sdu;
  assign q1_sdu_bad = q1_oversize || blocked_q[q1_req_q.filter];
  assign block_set = q1_valid_q && q1_req_q.psfp && !q1_req_q.early_drop && q1_oversize &&
      block_enable_q[q1_req_q.filter];
  assign block_filter = q1_req_q.filter;
  assign q1_reach   = q1_valid_q && q1_req_q.psfp && !q1_req_q.early_drop && !q1_sdu_bad;
  assign q1_touch   = q1_valid_q && q1_req_q.psfp && q1_req_q.meter_en;

  // Policing stage 2: gate check, and the meter learns whether it charges
  typedef struct packed {
    logic                psfp;
    logic [FILTER_W-1:0] filter;
    logic [SGATE_W-1:0]  sgate;
    logic                early_drop;
    logic                sdu_bad;
    logic                reach;
    logic                meter_en;
  } bj_police_frame_t;

  logic q2_valid_q;
  bj_police_frame_t q2_q;
  logic gate_drop;
  logic q2_charge;
  bj_psfp_res_e q2_result;

  always_ff @(posedge clk_i) begin
    q2_q.psfp       <= q1_req_q.psfp;
    q2_q.filter     <= q1_req_q.filter;
    q2_q.sgate      <= q1_req_q.sgate;
    q2_q.early_drop <= q1_req_q.early_drop;
    q2_q.sdu_bad    <= q1_sdu_bad;
    q2_q.reach      <= q1_reach;
    q2_q.meter_en   <= q1_req_q.meter_en;
  end

  bj_psfp_gate u_gate (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .sgate_i  (sgate_i),
      .valid_i  (q1_reach),
      .gate_i   (q1_req_q.sgate),
      .len_i    (q1_req_q.len),
      .closed_i (q1_req_q.gate_closed),
      .drop_o   (gate_drop),
      .ct_hold_o(ct_gate_hold_o),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(reg_rsp_o)
  );

  assign q2_charge = q2_q.reach && !gate_drop && q2_q.meter_en;

  always_comb begin
    if (!q2_q.psfp || q2_q.early_drop) q2_result = PSFP_DROP_OTHER;
    else if (q2_q.sdu_bad) q2_result = PSFP_DROP_SDU;
    else if (gate_drop) q2_result = PSFP_DROP_GATE;
    else q2_result = PSFP_PASS;
  end

  // Stages 3 to 8 wait for the meter
  localparam int WaitStages = POLICE_LAT - 2;

  typedef struct packed {
    logic                psfp;
    logic [FILTER_W-1:0] filter;
    logic [SGATE_W-1:0]  sgate;
    bj_psfp_res_e        result;
    logic                touch;
    logic                charge;
  } bj_police_wait_t;

  logic [WaitStages-1:0] wait_valid_q;
  bj_police_wait_t [WaitStages-1:0] wait_q;
  bj_police_wait_t q2_wait;

  always_comb begin
    q2_wait.psfp   = q2_q.psfp;
    q2_wait.filter = q2_q.filter;
    q2_wait.sgate  = q2_q.sgate;
    q2_wait.result = q2_result;
    q2_wait.touch  = q2_q.psfp && q2_q.meter_en;
    q2_wait.charge = q2_charge;
  end

  always_ff @(posedge clk_i) begin
    wait_q <= {wait_q[WaitStages-2:0], q2_wait};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q1_valid_q   <= 1'b0;
      q2_valid_q   <= 1'b0;
      wait_valid_q <= '0;
    end else begin
      q1_valid_q   <= pol_valid_i;
      q2_valid_q   <= q1_valid_q;
      wait_valid_q <= {wait_valid_q[WaitStages-2:0], q2_valid_q};
    end
  end

  // Flow meters
  logic meter_write;
  logic meter_read;
  logic meter_busy;
  logic meter_valid;
  logic meter_drop;
  logic meter_yellow;
  logic [METER_CFG_W:0] meter_rdata;
  logic meter_stall;

  assign meter_write = meter_cmd && !started_q && !meter_busy && cmd_write;
  assign meter_read  = meter_cmd && !started_q && !meter_busy && !cmd_write;

  bj_psfp_meter u_meter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_i     (!init_done_q),
      .init_addr_i(init_addr_q),
      .req_touch_i(pol_req_i.psfp && pol_req_i.meter_en),
      .req_meter_i(pol_req_i.meter),
      .stall_o    (meter_stall),
      .valid_i    (q1_touch),
      .meter_i    (q1_req_q.meter),
      .len_i      (q1_req_q.len),
      .dei_i      (q1_req_q.dei),
      .charge_i   (q2_charge),
      .res_valid_o(meter_valid),
      .res_drop_o (meter_drop),
      .res_yellow_o(meter_yellow),
      .cmd_write_i(meter_write),
      .cmd_read_i (meter_read),
      .cmd_index_i(cmd_q.index[METER_W-1:0]),
      .cmd_wdata_i(bj_meter_cfg_t'(cmd_q.wdata[METER_CFG_W-1:0])),
      .cmd_rdata_o(meter_rdata),
      .busy_o     (meter_busy)
  );

  // Commit takes no frame while a meter command waits or runs, when the meter
  // asks for a gap, or when a counter read needs a cycle without an outcome
  assign pol_hold_o = busy_q && cmd_q.target == TBL_METER || meter_stall || stat_gap_i;

  // Verdict
  bj_police_wait_t last;
  logic red;

  assign last = wait_q[WaitStages-1];
  assign red = last.charge && meter_drop;
  assign pol_valid_o = wait_valid_q[WaitStages-1];

  always_comb begin
    pol_drop_o = DROP_NONE;
    if (last.psfp) begin
      case (last.result)
        PSFP_DROP_SDU: pol_drop_o = DROP_MAX_SDU;
        PSFP_DROP_GATE: pol_drop_o = DROP_STREAM_GATE;
        default: pol_drop_o = red ? DROP_METER : DROP_NONE;
      endcase
    end
  end

  // A yellow frame that is not discarded leaves drop eligible
  assign pol_yellow_o = pol_valid_o && last.psfp && last.result == PSFP_PASS && last.charge &&
      meter_yellow && !meter_drop;

  always_comb begin
    stat_o.valid  = pol_valid_o && last.psfp;
    stat_o.filter = last.filter;
    stat_o.sgate  = last.sgate;
    stat_o.result = red ? PSFP_DROP_RED : last.result;
  end

  // A filter reads back with its BLOCKED flag
  bj_filter_entry_t filter_read;

  always_comb begin
    filter_read = bj_filter_entry_t'(filter_rdata);
    filter_read.blocked = blocked_q[cmd_q.index[FILTER_W-1:0]];
  end

  // Command completion
  always_comb begin
    done = 1'b0;
    done_rdata = '0;
    if (bad_cmd) begin
      done = 1'b1;
    end else if (sid_cmd) begin
      done = cmd_write ? !started_q : started_q;
      if (!cmd_write) done_rdata = TBL_DATA_W'(sid_rdata);
    end else if (filter_cmd) begin
      done = filter_done;
      if (!cmd_write) done_rdata = TBL_DATA_W'(filter_read);
    end else if (meter_cmd) begin
      done = cmd_write ? meter_write : started_q;
      if (!cmd_write) done_rdata = TBL_DATA_W'(meter_rdata);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      started_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      if (accept) busy_q <= 1'b1;
      else if (done) busy_q <= 1'b0;
      started_q <= busy_q && !done && (sid_read || meter_read || filter_flags_write ||
                                        started_q);
      rsp_valid_q <= done;
      rsp_q <= '0;
      if (done) begin
        rsp_q.err   <= bad_cmd;
        rsp_q.rdata <= done_rdata;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) cmd_q <= tbl_req_i;
  end

  assign tbl_rsp_valid_o = rsp_valid_q;
  assign tbl_rsp_o = rsp_q;

  // Every header gets a lookup slot, so the hit alone marks a used one
  logic unused_hit_valid;
  assign unused_hit_valid = sid_hit_valid;

  `BJ_ASSERT(PsfpTblValidHeld, tbl_valid_i && own_target && !tbl_ready_o |=>
             tbl_valid_i && $stable(tbl_req_i))
  `BJ_ASSERT(PsfpOneResponse, tbl_rsp_valid_o |=> !tbl_rsp_valid_o)
  `BJ_ASSERT(PsfpRspZeroWhenIdle, !tbl_rsp_valid_o |-> tbl_rsp_o == '0)
  `BJ_ASSERT(PsfpNoTableInInit, !init_done_q |-> !tbl_ready_o)
  `BJ_ASSERT(PsfpReadyOwnOnly, tbl_ready_o |-> own_target)
  `BJ_ASSERT(PsfpNoFrameOnHold, pol_hold_o |-> !pol_valid_i)
  `BJ_ASSERT(PsfpMeterResultAligned, meter_valid == (pol_valid_o && last.touch))
  `BJ_ASSERT_KNOWN(PsfpPolValidKnown, pol_valid_o)
  `BJ_ASSERT(PsfpDropKnown, pol_valid_o |-> !$isunknown(pol_drop_o))
  `BJ_ASSERT(PsfpYellowPasses, pol_yellow_o |-> pol_drop_o == DROP_NONE)
  `BJ_ASSERT(PsfpWildcardEntryFits, filter_hit_q && filter_wild_q |->
             filter_entry.enable && filter_entry.wildcard_en &&
             filter_entry.pcp == pcp_q[TupleDelay-1])
  `BJ_ASSERT(PsfpFilterWriteOnce, filter_write |=> !filter_write)
  `BJ_ASSERT(PsfpLookKnown, look_o.psfp |-> !$isunknown(look_o))

endmodule
