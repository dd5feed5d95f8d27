// Management port receive gearbox. Pairs of 64-bit beats are packed into
// 128-bit beats and every frame is steered whole to the express or the
// preemptable context of port 8 by its sideband class, one frame at a time.
// The time of the first host handshake travels with the frame as its stamp,
// because the context sees the first packed beat only cycles later.

`include "bj_assert.svh"

module bj_rx_gearbox
  import bj_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             init_done_i,
    // The stamp leaves out the fraction
    /* verilator lint_off UNUSEDSIGNAL */
    input  bj_time_t                         time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the preemptable class mask of port 8 steers frames here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bj_port_cfg_t                     cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             mgmt_tvalid_i,
    output logic                             mgmt_tready_o,
    input  logic           [MGMT_DATA_W-1:0] mgmt_tdata_i,
    input  logic           [MGMT_KEEP_W-1:0] mgmt_tkeep_i,
    input  logic                             mgmt_tlast_i,
    input  logic                             mgmt_tuser_i,
    input  bj_host_rx_sb_t                   mgmt_sb_i,
    output logic           [  NUM_SIDES-1:0] rx_valid_o,
    input  logic           [  NUM_SIDES-1:0] rx_ready_i,
    output bj_beat_t       [  NUM_SIDES-1:0] rx_beat_o,
    output bj_host_rx_sb_t [  NUM_SIDES-1:0] rx_host_o,
    output bj_ts_t         [  NUM_SIDES-1:0] rx_ts_o
);

  // Low half and frame state
  logic have_low_q;
  logic [MGMT_DATA_W-1:0] low_data_q;
  logic [MGMT_KEEP_W-1:0] low_keep_q;
  logic low_err_q;
  logic in_frame_q;
  logic frame_side_q;
  bj_host_rx_sb_t frame_sb_q;
  bj_ts_t frame_ts_q;

  // Output beat
  logic out_valid_q;
  logic out_side_q;
  bj_beat_t out_beat_q;
  bj_host_rx_sb_t out_sb_q;
  bj_ts_t out_ts_q;

  logic out_free;
  logic accept;
  logic push;
  logic side;
  bj_host_rx_sb_t sideband;
  bj_ts_t stamp;
  bj_beat_t beat;

  assign out_free = !out_valid_q || rx_ready_i[out_side_q];
  assign mgmt_tready_o = init_done_i && out_free;
  assign accept = mgmt_tvalid_i && mgmt_tready_o;
  assign push = accept && (have_low_q || mgmt_tlast_i);

  assign side = in_frame_q ? frame_side_q : cfg_i.preempt[mgmt_sb_i.tclass];
  assign sideband = in_frame_q ? frame_sb_q : mgmt_sb_i;
  assign stamp = in_frame_q ? frame_ts_q : {time_i.sec, time_i.ns};

  // A last beat in the low half leaves the high half empty
  always_comb begin
    beat = '0;
    if (have_low_q) begin
      beat.data = {mgmt_tdata_i, low_data_q};
      beat.keep = {mgmt_tkeep_i, low_keep_q};
      beat.err  = low_err_q || mgmt_tuser_i;
    end else begin
      beat.data = {{MGMT_DATA_W{1'b0}}, mgmt_tdata_i};
      beat.keep = {{MGMT_KEEP_W{1'b0}}, mgmt_tkeep_i};
      beat.err  = mgmt_tuser_i;
    end
    beat.last = mgmt_tlast_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_low_q   <= 1'b0;
      in_frame_q   <= 1'b0;
      frame_side_q <= 1'b0;
      frame_sb_q   <= '0;
      frame_ts_q   <= '0;
      out_valid_q  <= 1'b0;
      out_side_q   <= 1'b0;
      out_sb_q     <= '0;
      out_ts_q     <= '0;
    end else begin
      if (accept) begin
        have_low_q   <= !have_low_q && !mgmt_tlast_i;
        in_frame_q   <= !mgmt_tlast_i;
        frame_side_q <= side;
        frame_sb_q   <= sideband;
        frame_ts_q   <= stamp;
      end
      if (push) begin
        out_valid_q <= 1'b1;
        out_side_q  <= side;
        out_sb_q    <= sideband;
        out_ts_q    <= stamp;
      end else if (out_valid_q && rx_ready_i[out_side_q]) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && !have_low_q) begin
      low_data_q <= mgmt_tdata_i;
      low_keep_q <= mgmt_tkeep_i;
      low_err_q  <= mgmt_tuser_i;
    end
    if (push) out_beat_q <= beat;
  end

  always_comb begin
    for (int s = 0; s < NUM_SIDES; s++) begin
      rx_valid_o[s] = out_valid_q && out_side_q == 1'(s);
      rx_beat_o[s]  = out_beat_q;
      rx_host_o[s]  = out_sb_q;
      rx_ts_o[s]    = out_ts_q;
    end
  end

  `BJ_ASSERT(MgmtInStable, mgmt_tvalid_i && !mgmt_tready_o |=> mgmt_tvalid_i && $stable
                           (mgmt_tdata_i))
  `BJ_ASSERT(OutStable, out_valid_q && !rx_ready_i[out_side_q] |=> out_valid_q && $stable
                        (out_beat_q))
  `BJ_ASSERT(StampHeldInFrame, in_frame_q |=> $stable(frame_ts_q))
  `BJ_ASSERT(NoReadyBeforeInit, !init_done_i |-> !mgmt_tready_o)
  `BJ_ASSERT(OneSideValid, $onehot0(rx_valid_o))
  `BJ_ASSERT_KNOWN(MgmtReadyKnown, mgmt_tready_o)

endmodule
