// Management unit: register access, configuration, table commands and statistics

`include "bj_assert.svh"

// The AXI4-Lite slave turns bus accesses into one register write port and one
// read port. Three blocks own disjoint parts of the address map (the
// configuration and time registers, the table command registers, and the
// counters with the status registers), and each answers the addresses it
// owns. An address nobody owns, or a write the owner refuses, gets SLVERR.
module bj_mgmt
  import bj_pkg::*;
(
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    input  logic                                                               init_done_i,
    // AXI4-Lite slave
    input  logic            [AXIL_ADDR_W-1:0]                                  s_axil_awaddr_i,
    input  logic                                                               s_axil_awvalid_i,
    output logic                                                               s_axil_awready_o,
    input  logic            [           31:0]                                  s_axil_wdata_i,
    input  logic            [            3:0]                                  s_axil_wstrb_i,
    input  logic                                                               s_axil_wvalid_i,
    output logic                                                               s_axil_wready_o,
    output logic            [            1:0]                                  s_axil_bresp_o,
    output logic                                                               s_axil_bvalid_o,
    input  logic                                                               s_axil_bready_i,
    input  logic            [AXIL_ADDR_W-1:0]                                  s_axil_araddr_i,
    input  logic                                                               s_axil_arvalid_i,
    output logic                                                               s_axil_arready_o,
    output logic            [           31:0]                                  s_axil_rdata_o,
    output logic            [            1:0]                                  s_axil_rresp_o,
    output logic                                                               s_axil_rvalid_o,
    input  logic                                                               s_axil_rready_i,
    output logic                                                               irq_o,
    // Configuration to every unit
    output bj_cfg_t                                                            cfg_o,
    // Table bus to forwarding
    output logic                                                               tbl_valid_o,
    input  logic                                                               tbl_ready_i,
    output bj_tbl_req_t                                                        tbl_req_o,
    input  logic                                                               tbl_rsp_valid_i,
    input  bj_tbl_rsp_t                                                        tbl_rsp_i,
    // Time counter
    output bj_time_ctl_t                                                       time_ctl_o,
    input  bj_time_t                                                           time_i,
    // Statistics and status
    input  bj_rx_stat_t     [NUM_STREAMS-1:0]                                  rx_stat_i,
    input  logic            [NUM_STREAMS-1:0]                                  tx_frame_i,
    input  bj_commit_stat_t                                                    commit_stat_i,
    input  logic            [  NUM_PORTS-1:0][NUM_CLASSES-1:0]                 tail_drop_i,
    input  logic            [ CELL_CNT_W-1:0]                                  free_cells_i,
    input  logic            [ DESC_CNT_W-1:0]                                  free_desc_i,
    input  logic            [NUM_STREAMS-1:0][ CELL_CNT_W-1:0]                 ctx_used_i,
    input  logic            [  NUM_PORTS-1:0][NUM_CLASSES-1:0][CELL_CNT_W-1:0] class_used_i,
    input  logic            [  NUM_PORTS-1:0][NUM_CLASSES-1:0][DESC_CNT_W-1:0] queue_frames_i
);

  logic wr_req;
  logic wr_en;
  logic [AXIL_ADDR_W-1:2] wr_word;
  logic [31:0] wr_data;
  logic [3:0] wr_strb;
  logic wr_hold;
  logic wr_err;
  logic rd_en;
  logic [AXIL_ADDR_W-1:2] rd_word;
  logic [31:0] rd_data;
  logic rd_err;

  logic regs_wr_hit;
  logic regs_wr_err;
  logic regs_rd_hit;
  logic [31:0] regs_rd_data;
  logic table_wr_hit;
  logic table_wr_err;
  logic table_rd_hit;
  logic [31:0] table_rd_data;
  logic counters_wr_hit;
  logic counters_rd_hit;
  logic [31:0] counters_rd_data;
  logic tbl_done;
  logic tbl_err;

  bj_mgmt_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .wr_req_o        (wr_req),
      .wr_en_o         (wr_en),
      .wr_word_o       (wr_word),
      .wr_data_o       (wr_data),
      .wr_strb_o       (wr_strb),
      .wr_hold_i       (wr_hold),
      .wr_err_i        (wr_err),
      .rd_en_o         (rd_en),
      .rd_word_o       (rd_word),
      .rd_data_i       (rd_data),
      .rd_err_i        (rd_err)
  );

  bj_mgmt_regs u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done_i),
      .wr_en_i    (wr_en),
      .wr_word_i  (wr_word),
      .wr_data_i  (wr_data),
      .wr_strb_i  (wr_strb),
      .wr_hit_o   (regs_wr_hit),
      .wr_err_o   (regs_wr_err),
      .rd_word_i  (rd_word),
      .rd_hit_o   (regs_rd_hit),
      .rd_data_o  (regs_rd_data),
      .tbl_done_i (tbl_done),
      .tbl_err_i  (tbl_err),
      .irq_o      (irq_o),
      .cfg_o      (cfg_o),
      .time_ctl_o (time_ctl_o),
      .time_i     (time_i)
  );

  bj_mgmt_table u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_i),
      .wr_req_i       (wr_req),
      .wr_en_i        (wr_en),
      .wr_word_i      (wr_word),
      .wr_data_i      (wr_data),
      .wr_strb_i      (wr_strb),
      .wr_hit_o       (table_wr_hit),
      .wr_err_o       (table_wr_err),
      .wr_hold_o      (wr_hold),
      .rd_word_i      (rd_word),
      .rd_hit_o       (table_rd_hit),
      .rd_data_o      (table_rd_data),
      .done_o         (tbl_done),
      .done_err_o     (tbl_err),
      .tbl_valid_o    (tbl_valid_o),
      .tbl_ready_i    (tbl_ready_i),
      .tbl_req_o      (tbl_req_o),
      .tbl_rsp_valid_i(tbl_rsp_valid_i),
      .tbl_rsp_i      (tbl_rsp_i)
  );

  bj_mgmt_counters u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_word_i     (wr_word),
      .wr_hit_o      (counters_wr_hit),
      .rd_word_i     (rd_word),
      .rd_hit_o      (counters_rd_hit),
      .rd_data_o     (counters_rd_data),
      .rx_stat_i     (rx_stat_i),
      .tx_frame_i    (tx_frame_i),
      .commit_stat_i (commit_stat_i),
      .tail_drop_i   (tail_drop_i),
      .free_cells_i  (free_cells_i),
      .free_desc_i   (free_desc_i),
      .ctx_used_i    (ctx_used_i),
      .class_used_i  (class_used_i),
      .queue_frames_i(queue_frames_i)
  );

  // Response codes: an unmapped address or a refused write gets SLVERR
  assign wr_err = !(regs_wr_hit || table_wr_hit || counters_wr_hit) || regs_wr_err ||
      table_wr_err || counters_wr_hit;
  assign rd_err = !(regs_rd_hit || table_rd_hit || counters_rd_hit);
  assign rd_data = regs_rd_data | table_rd_data | counters_rd_data;

  // Address map
  `BJ_ASSERT_I(one_read_owner, !rd_en || $onehot0({regs_rd_hit, table_rd_hit, counters_rd_hit}))
  `BJ_ASSERT_I(one_write_owner, !wr_req || $onehot0({regs_wr_hit, table_wr_hit, counters_wr_hit}))
  `BJ_ASSERT(write_hold_only_table, wr_hold |-> table_wr_hit)

endmodule
