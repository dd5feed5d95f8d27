// Flow meters: 256 two-rate, three-color meters whose parameters and state
// sit in RAM. A frame reads both in its first stage, turns the ticks since
// the meter's last update into token credits over three stages, refills the
// buckets over two more and takes its tokens in one stage. A frame whose
// meter has an update in flight takes that frame's state from the write-back
// history instead of RAM: at the refill when it is 3 to 7 frames ahead, and
// at the token take when it is 1 or 2 ahead. The second case only works with
// no credit, so we stall commit for a frame that would follow its meter by one
// or two cycles across a tick boundary.

`include "bj_assert.svh"

module bj_psfp_meter
  import bj_pkg::*;
  import bj_psfp_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          init_i,
    input  logic          [  METER_W-1:0] init_addr_i,
    // Frame offered by commit, stalled when it must not be taken
    input  logic                          req_touch_i,
    input  logic          [  METER_W-1:0] req_meter_i,
    output logic                          stall_o,
    // Frame, one per cycle; charge_i comes one cycle after valid_i
    input  logic                          valid_i,
    input  logic          [  METER_W-1:0] meter_i,
    input  logic          [    LEN_W-1:0] len_i,
    input  logic                          dei_i,
    input  logic                          charge_i,
    // Result, seven cycles after valid_i
    output logic                          res_valid_o,
    output logic                          res_drop_o,
    output logic                          res_yellow_o,
    // Table access, only while no frame is in flight
    input  logic                          cmd_write_i,
    input  logic                          cmd_read_i,
    input  logic          [  METER_W-1:0] cmd_index_i,
    input  bj_meter_cfg_t                 cmd_wdata_i,
    output logic          [METER_CFG_W:0] cmd_rdata_o,
    output logic                          busy_o
);

  // Tick counter
  logic [TICK_CYCLES_W-1:0] prescale_q;
  logic [TICK_W-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
      now_q <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      if (prescale_q == '1) now_q <= now_q + 1'b1;
    end
  end

  // A tick boundary lands between the request and its stage 1 when the
  // prescaler is in its last two counts
  localparam logic [TICK_CYCLES_W-1:0] StallFrom = '1 - TICK_CYCLES_W'(1);

  logic m1_valid_q;
  logic [METER_W-1:0] m1_meter_q;

  assign stall_o = req_touch_i && prescale_q >= StallFrom &&
      (valid_i && meter_i == req_meter_i || m1_valid_q && m1_meter_q == req_meter_i);

  // Parameter and state RAMs
  bj_meter_cfg_t cfg_rdata;
  bj_meter_state_t state_rdata;
  logic cfg_we;
  logic [METER_W-1:0] cfg_waddr;
  bj_meter_cfg_t cfg_wdata;
  logic state_we;
  logic [METER_W-1:0] state_waddr;
  bj_meter_state_t state_wdata;
  logic re;
  logic [METER_W-1:0] raddr;

  // Write-back history, entry 0 is written to RAM
  typedef struct packed {
    logic [METER_W-1:0] meter;
    logic               drop;
    logic               yellow;
    bj_meter_state_t    state;
  } bj_meter_hist_t;

  logic [METER_HIST-1:0] hist_valid_q;
  bj_meter_hist_t [METER_HIST-1:0] hist_q;
  bj_meter_state_t reset_state;

  always_comb begin
    reset_state.mark_red = 1'b0;
    reset_state.last = now_q;
    reset_state.te = full_bucket(cmd_wdata_i.ebs);
    reset_state.tc = full_bucket(cmd_wdata_i.cbs);
  end

  assign re = valid_i || cmd_read_i;
  assign raddr = valid_i ? meter_i : cmd_index_i;
  assign cfg_we = init_i || cmd_write_i;
  assign cfg_waddr = init_i ? init_addr_i : cmd_index_i;
  assign cfg_wdata = init_i ? '0 : cmd_wdata_i;
  assign state_we = init_i || cmd_write_i || hist_valid_q[0];

  always_comb begin
    if (init_i) begin
      state_waddr = init_addr_i;
      state_wdata = '0;
    end else if (cmd_write_i) begin
      state_waddr = cmd_index_i;
      state_wdata = reset_state;
    end else begin
      state_waddr = hist_q[0].meter;
      state_wdata = hist_q[0].state;
    end
  end

  bj_ram_tp #(
      .DEPTH(NUM_METERS),
      .WIDTH(METER_CFG_W)
  ) u_cfg_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (cfg_we),
      .waddr_i(cfg_waddr),
      .wdata_i(cfg_wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(cfg_rdata)
  );

  bj_ram_tp #(
      .DEPTH(NUM_METERS),
      .WIDTH(METER_STATE_W)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wdata_i(state_wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(state_rdata)
  );

  assign cmd_rdata_o = {state_rdata.mark_red, cfg_rdata};

  // Stage 1: RAM data, and the elapsed ticks since the last update in RAM
  // or in flight
  logic [LEN_W-1:0] m1_len_q;
  logic m1_dei_q;

  always_ff @(posedge clk_i) begin
    m1_meter_q <= meter_i;
    m1_len_q   <= len_i;
    m1_dei_q   <= dei_i;
  end

  typedef struct packed {
    logic [METER_W-1:0]    meter;
    logic [LEN_W-1:0]      len;
    logic                  green_in;
    logic                  charge;
    bj_meter_cfg_t         cfg;
    bj_meter_state_t       state;
    logic                  ahead_close;
    logic                  ahead_far;
    logic [HIST_SEL_W-1:0] pred_sel;
  } bj_meter_stage_t;

  logic m2_valid_q;
  logic m3_valid_q;
  logic m4_valid_q;
  logic m5_valid_q;
  logic m6_valid_q;
  bj_meter_stage_t m2_q;
  bj_meter_stage_t m3_q;
  bj_meter_stage_t m4_q;
  bj_meter_stage_t m5_q;
  bj_meter_stage_t m6_q;
  logic [ELAPSED_W-1:0] m2_elapsed_q;

  // Frames ahead by distance 1 to 7, nearest first
  logic [METER_HIST-1:0] ahead_valid;
  logic [METER_HIST-1:0][METER_W-1:0] ahead_meter;
  logic [METER_HIST-1:0][TICK_W-1:0] ahead_last;

  always_comb begin
    ahead_valid = {hist_valid_q[1:0], m6_valid_q, m5_valid_q, m4_valid_q, m3_valid_q, m2_valid_q};
    ahead_meter = {
      hist_q[1].meter, hist_q[0].meter, m6_q.meter, m5_q.meter, m4_q.meter, m3_q.meter, m2_q.meter
    };
    ahead_last = {
      hist_q[1].state.last,
      hist_q[0].state.last,
      m6_q.state.last,
      m5_q.state.last,
      m4_q.state.last,
      m3_q.state.last,
      m2_q.state.last
    };
  end

  logic m1_pred;
  logic [HIST_SEL_W-1:0] m1_pred_sel;
  logic [TICK_W-1:0] m1_pred_last;
  logic [TICK_W-1:0] m1_span;
  logic [ELAPSED_W-1:0] m1_elapsed;

  always_comb begin
    m1_pred = 1'b0;
    m1_pred_sel = '0;
    m1_pred_last = '0;
    for (int d = METER_HIST - 1; d >= 0; d--) begin
      if (ahead_valid[d] && ahead_meter[d] == m1_meter_q) begin
        m1_pred = 1'b1;
        m1_pred_sel = HIST_SEL_W'(d);
        m1_pred_last = ahead_last[d];
      end
    end
  end

  assign m1_span = now_q - (m1_pred ? m1_pred_last : state_rdata.last);
  assign m1_elapsed = m1_span[TICK_W-1:ELAPSED_W] != '0 ? '1 : m1_span[ELAPSED_W-1:0];

  always_ff @(posedge clk_i) begin
    m2_q.meter <= m1_meter_q;
    m2_q.len <= m1_len_q;
    m2_q.green_in <= !(cfg_rdata.color_aware && m1_dei_q);
    m2_q.charge <= charge_i;
    m2_q.cfg <= cfg_rdata;
    m2_q.state <= state_rdata;
    m2_q.state.last <= now_q;
    m2_q.ahead_close <= m1_pred && m1_pred_sel < HIST_SEL_W'(2);
    m2_q.ahead_far <= m1_pred && m1_pred_sel >= HIST_SEL_W'(2);
    m2_q.pred_sel <= m1_pred_sel;
    m2_elapsed_q <= m1_elapsed;
  end

  // Stage 2: partial products of the elapsed ticks and both rates
  logic [PART_W-1:0] m3_cir_lo_q;
  logic [PART_W-1:0] m3_cir_hi_q;
  logic [PART_W-1:0] m3_eir_lo_q;
  logic [PART_W-1:0] m3_eir_hi_q;

  always_ff @(posedge clk_i) begin
    m3_q <= m2_q;
    m3_cir_lo_q <= PART_W'(m2_elapsed_q[HALF_W-1:0]) * PART_W'(m2_q.cfg.cir);
    m3_cir_hi_q <= PART_W'(m2_elapsed_q[ELAPSED_W-1:HALF_W]) * PART_W'(m2_q.cfg.cir);
    m3_eir_lo_q <= PART_W'(m2_elapsed_q[HALF_W-1:0]) * PART_W'(m2_q.cfg.eir);
    m3_eir_hi_q <= PART_W'(m2_elapsed_q[ELAPSED_W-1:HALF_W]) * PART_W'(m2_q.cfg.eir);
  end

  // Stage 3: credits, saturated above any bucket
  logic [PRODUCT_W-1:0] m3_cir_product;
  logic [PRODUCT_W-1:0] m3_eir_product;
  logic [ CREDIT_W-1:0] m4_cir_credit_q;
  logic [ CREDIT_W-1:0] m4_eir_credit_q;

  assign m3_cir_product = PRODUCT_W'(m3_cir_lo_q) + (PRODUCT_W'(m3_cir_hi_q) << HALF_W);
  assign m3_eir_product = PRODUCT_W'(m3_eir_lo_q) + (PRODUCT_W'(m3_eir_hi_q) << HALF_W);

  always_ff @(posedge clk_i) begin
    m4_q <= m3_q;
    m4_cir_credit_q <= m3_cir_product[PRODUCT_W-1:CREDIT_W] != '0 ? '1 :
        m3_cir_product[CREDIT_W-1:0];
    m4_eir_credit_q <= m3_eir_product[PRODUCT_W-1:CREDIT_W] != '0 ? '1 :
        m3_eir_product[CREDIT_W-1:0];
  end

  // Stage 4: committed sum and its overflow, excess sum. The sums are kept
  // to bucket width because they are used only when below the bucket.
  logic [TOKEN_W-1:0] m4_tc;
  logic [TOKEN_W-1:0] m4_te;
  logic m4_mark_red;
  logic [HIST_SEL_W-1:0] m4_hist;

  assign m4_hist = m4_q.pred_sel - HIST_SEL_W'(2);
  assign m4_tc = m4_q.ahead_far ? hist_q[m4_hist].state.tc : m4_q.state.tc;
  assign m4_te = m4_q.ahead_far ? hist_q[m4_hist].state.te : m4_q.state.te;
  assign m4_mark_red = m4_q.ahead_far ? hist_q[m4_hist].state.mark_red : m4_q.state.mark_red;

  localparam int SumW = CREDIT_W + 1;
  localparam int ExcessW = SumW + 1;
  logic [TOKEN_W-1:0] m5_tc_sum_q;
  logic [SumW:0] m5_tc_over_q;
  logic [SumW-1:0] m5_te_sum_q;

  always_ff @(posedge clk_i) begin
    m5_q <= m4_q;
    m5_q.state.mark_red <= m4_mark_red;
    m5_tc_sum_q <= m4_tc + TOKEN_W'(m4_cir_credit_q);
    m5_tc_over_q <= (SumW + 1)'(m4_tc) + (SumW + 1)'(m4_cir_credit_q) -
        (SumW + 1)'(full_bucket(m4_q.cfg.cbs));
    m5_te_sum_q <= SumW'(m4_te) + SumW'(m4_eir_credit_q);
  end

  // Stage 5: clamp both buckets; the overflow V feeds the excess bucket
  // only with the coupling flag
  logic m5_over;
  logic [ExcessW-1:0] m5_spill;
  logic [TOKEN_W-1:0] m5_te_sum;
  logic [ExcessW:0] m5_te_excess;

  assign m5_over = !m5_tc_over_q[SumW];
  assign m5_spill = m5_over && m5_q.cfg.coupling ? ExcessW'(m5_tc_over_q[SumW-1:0]) : '0;
  assign m5_te_sum = TOKEN_W'(m5_te_sum_q) + TOKEN_W'(m5_spill);
  assign m5_te_excess = (ExcessW + 1)'(m5_te_sum_q) + (ExcessW + 1)'(m5_spill) -
      (ExcessW + 1)'(full_bucket(m5_q.cfg.ebs));

  always_ff @(posedge clk_i) begin
    m6_q <= m5_q;
    m6_q.state.tc <= m5_over ? full_bucket(m5_q.cfg.cbs) : m5_tc_sum_q;
    m6_q.state.te <= m5_te_excess[ExcessW] ? m5_te_sum : full_bucket(m5_q.cfg.ebs);
  end

  // Stage 6: color and token take. This is the only stage that depends on
  // the previous frame of the meter, through the history.
  bj_meter_state_t m6_in;
  logic [TOKEN_W-1:0] m6_need;
  logic [TOKEN_W:0] m6_tc_left;
  logic [TOKEN_W:0] m6_te_left;
  logic m6_green;
  logic m6_yellow;
  logic m6_red;
  bj_meter_hist_t m6_out;

  always_comb begin
    m6_in = m6_q.state;
    if (m6_q.ahead_close) begin
      m6_in.tc = hist_q[m6_q.pred_sel].state.tc;
      m6_in.te = hist_q[m6_q.pred_sel].state.te;
      m6_in.mark_red = hist_q[m6_q.pred_sel].state.mark_red;
    end
  end

  assign m6_need = {BURST_W'(m6_q.len), {FRAC_BITS{1'b0}}};
  assign m6_tc_left = {1'b0, m6_in.tc} - {1'b0, m6_need};
  assign m6_te_left = {1'b0, m6_in.te} - {1'b0, m6_need};
  assign m6_green = m6_q.charge && !m6_in.mark_red && m6_q.green_in && !m6_tc_left[TOKEN_W];
  assign m6_yellow = m6_q.charge && !m6_in.mark_red && !m6_green && !m6_te_left[TOKEN_W];
  assign m6_red = m6_q.charge && !m6_green && !m6_yellow;

  always_comb begin
    m6_out.meter = m6_q.meter;
    m6_out.drop  = m6_red || (m6_yellow && m6_q.cfg.drop_yellow);
    m6_out.yellow = m6_yellow;
    m6_out.state = m6_in;
    if (m6_green) m6_out.state.tc = m6_tc_left[TOKEN_W-1:0];
    if (m6_yellow) m6_out.state.te = m6_te_left[TOKEN_W-1:0];
    if (m6_red && m6_q.cfg.mark_red_enable) m6_out.state.mark_red = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    hist_q <= {hist_q[METER_HIST-2:0], m6_out};
  end

  // Valid chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q   <= 1'b0;
      m2_valid_q   <= 1'b0;
      m3_valid_q   <= 1'b0;
      m4_valid_q   <= 1'b0;
      m5_valid_q   <= 1'b0;
      m6_valid_q   <= 1'b0;
      hist_valid_q <= '0;
    end else begin
      m1_valid_q   <= valid_i;
      m2_valid_q   <= m1_valid_q;
      m3_valid_q   <= m2_valid_q;
      m4_valid_q   <= m3_valid_q;
      m5_valid_q   <= m4_valid_q;
      m6_valid_q   <= m5_valid_q;
      hist_valid_q <= {hist_valid_q[METER_HIST-2:0], m6_valid_q};
    end
  end

  // The distance class is used by stage 4 and 6 each
  logic unused_ahead;
  assign unused_ahead = m6_q.ahead_far ^ m4_q.ahead_close;

  assign res_valid_o = hist_valid_q[0];
  assign res_drop_o = hist_q[0].drop;
  assign res_yellow_o = hist_q[0].yellow;
  assign busy_o = valid_i || m1_valid_q || m2_valid_q || m3_valid_q || m4_valid_q ||
      m5_valid_q || m6_valid_q || hist_valid_q[0];

  `BJ_ASSERT(MeterCmdWhenIdle, cmd_write_i || cmd_read_i |-> !busy_o && !init_i)
  `BJ_ASSERT(MeterNoFrameInInit, init_i |-> !valid_i)
  `BJ_ASSERT(MeterCloseInHistory, m6_valid_q && m6_q.ahead_close |->
             hist_valid_q[m6_q.pred_sel] && hist_q[m6_q.pred_sel].meter == m6_q.meter)
  `BJ_ASSERT(MeterFarInHistory, m4_valid_q && m4_q.ahead_far |->
             hist_valid_q[m4_hist] && hist_q[m4_hist].meter == m4_q.meter)
  `BJ_ASSERT(MeterCloseNoCredit, m2_valid_q && m2_q.ahead_close |-> m2_elapsed_q == '0)
  `BJ_ASSERT(MeterTokensInBucket, m6_valid_q |-> m6_out.state.tc <= full_bucket(m6_q.cfg.cbs) &&
             m6_out.state.te <= full_bucket(m6_q.cfg.ebs))
  `BJ_ASSERT_KNOWN(MeterResultKnown, res_valid_o)
  `BJ_ASSERT(MeterDropKnown, res_valid_o |-> !$isunknown(res_drop_o))

endmodule
