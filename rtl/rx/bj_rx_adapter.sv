// Receive adapter of one port: an express and a preemptable context that
// share only the port configuration and the time.

`include "bj_assert.svh"

module bj_rx_adapter
  import bj_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            init_done_i,
    input  bj_port_cfg_t                                    cfg_i,
    input  bj_time_t                                        time_i,
    input  logic           [NUM_SIDES-1:0]                  rx_valid_i,
    output logic           [NUM_SIDES-1:0]                  rx_ready_o,
    input  bj_beat_t       [NUM_SIDES-1:0]                  rx_beat_i,
    input  bj_host_rx_sb_t [NUM_SIDES-1:0]                  rx_host_i,
    input  bj_ts_t         [NUM_SIDES-1:0]                  rx_ts_i,
    input  logic           [NUM_SIDES-1:0]                  alloc_valid_i,
    input  bj_cell_t       [NUM_SIDES-1:0]                  alloc_cell_i,
    output logic           [NUM_SIDES-1:0]                  alloc_ready_o,
    input  logic           [NUM_SIDES-1:0]                  alloc_dry_i,
    input  logic           [NUM_SIDES-1:0][NUM_CLASSES-1:0] adm_ok_i,
    output logic           [NUM_SIDES-1:0]                  wr_valid_o,
    input  logic           [NUM_SIDES-1:0]                  wr_ready_i,
    output bj_wr_req_t     [NUM_SIDES-1:0]                  wr_req_o,
    output logic           [NUM_SIDES-1:0]                  hdr_valid_o,
    input  logic           [NUM_SIDES-1:0]                  hdr_ready_i,
    output bj_hdr_t        [NUM_SIDES-1:0]                  hdr_o,
    output logic           [NUM_SIDES-1:0]                  end_valid_o,
    output bj_end_t        [NUM_SIDES-1:0]                  end_o,
    input  logic           [NUM_SIDES-1:0]                  retire_i,
    output bj_rx_stat_t    [NUM_SIDES-1:0]                  stat_o,
    input  bj_ct_replay_t                                   ct_replay_i,
    output bj_ct_prog_t                                     ct_prog_o,
    output bj_ct_stream_t                                   ct_stream_o
);

  bj_ct_prog_t [NUM_SIDES-1:0] ct_prog;
  bj_ct_stream_t [NUM_SIDES-1:0] ct_stream;

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_side
    bj_rx_context #(
        .PORT(PORT),
        .SIDE(side)
    ) u_context (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .init_done_i  (init_done_i),
        .cfg_i        (cfg_i),
        .time_i       (time_i),
        .rx_valid_i   (rx_valid_i[side]),
        .rx_ready_o   (rx_ready_o[side]),
        .rx_beat_i    (rx_beat_i[side]),
        .rx_host_i    (rx_host_i[side]),
        .rx_ts_i      (rx_ts_i[side]),
        .alloc_valid_i(alloc_valid_i[side]),
        .alloc_cell_i (alloc_cell_i[side]),
        .alloc_ready_o(alloc_ready_o[side]),
        .alloc_dry_i  (alloc_dry_i[side]),
        .adm_ok_i     (adm_ok_i[side]),
        .wr_valid_o   (wr_valid_o[side]),
        .wr_ready_i   (wr_ready_i[side]),
        .wr_req_o     (wr_req_o[side]),
        .hdr_valid_o  (hdr_valid_o[side]),
        .hdr_ready_i  (hdr_ready_i[side]),
        .hdr_o        (hdr_o[side]),
        .end_valid_o  (end_valid_o[side]),
        .end_o        (end_o[side]),
        .retire_i     (retire_i[side]),
        .stat_o       (stat_o[side]),
        .ct_replay_i  (side == SIDE_EXP ? ct_replay_i : '0),
        .ct_prog_o    (ct_prog[side]),
        .ct_stream_o  (ct_stream[side])
    );
  end

  // Only the express context of a network port follows its frames
  assign ct_prog_o = ct_prog[SIDE_EXP];
  assign ct_stream_o = ct_stream[SIDE_EXP];

  logic unused_ct;
  assign unused_ct = ^{ct_prog[SIDE_PRE], ct_stream[SIDE_PRE]};

  `BJ_ASSERT_KNOWN(RxReadyKnown, rx_ready_o)
  `BJ_ASSERT_KNOWN(EndValidKnown, end_valid_o)

endmodule
