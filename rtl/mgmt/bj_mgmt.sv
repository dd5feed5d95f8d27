// Management unit: register access, configuration, table commands,
// statistics, interrupts and egress timestamps

`include "bj_assert.svh"

// The AXI4-Lite slave turns bus accesses into one register write port and one
// read port. The blocks behind it own disjoint parts of the address map and
// each answers the addresses it owns. Counters and the regions of other units
// answer some cycles later through the read answer port and the write hold.
// An address nobody owns, or a write the owner refuses, gets SLVERR.
module bj_mgmt
  import bj_pkg::*;
  import bj_mgmt_pkg::*;
(
    input  logic                                                                   clk_i,
    input  logic                                                                   rst_ni,
    input  logic                                                                   init_done_i,
    // AXI4-Lite slave
    input  logic            [    AXIL_ADDR_W-1:0]                                  s_axil_awaddr_i,
    input  logic                                                                   s_axil_awvalid_i,
    output logic                                                                   s_axil_awready_o,
    input  logic            [               31:0]                                  s_axil_wdata_i,
    input  logic            [                3:0]                                  s_axil_wstrb_i,
    input  logic                                                                   s_axil_wvalid_i,
    output logic                                                                   s_axil_wready_o,
    output logic            [                1:0]                                  s_axil_bresp_o,
    output logic                                                                   s_axil_bvalid_o,
    input  logic                                                                   s_axil_bready_i,
    input  logic            [    AXIL_ADDR_W-1:0]                                  s_axil_araddr_i,
    input  logic                                                                   s_axil_arvalid_i,
    output logic                                                                   s_axil_arready_o,
    output logic            [               31:0]                                  s_axil_rdata_o,
    output logic            [                1:0]                                  s_axil_rresp_o,
    output logic                                                                   s_axil_rvalid_o,
    input  logic                                                                   s_axil_rready_i,
    output logic                                                                   irq_o,
    // Configuration to every unit
    output bj_cfg_t                                                                cfg_o,
    // Table bus, shared by every unit that holds a table
    input  logic            [NUM_TBL_TARGETS-1:0]                                  tbl_present_i,
    output logic                                                                   tbl_valid_o,
    input  logic                                                                   tbl_ready_i,
    output bj_tbl_req_t                                                            tbl_req_o,
    input  logic                                                                   tbl_rsp_valid_i,
    input  bj_tbl_rsp_t                                                            tbl_rsp_i,
    // Register regions of the gate engine and of stream filtering
    output bj_reg_req_t                                                            gate_reg_req_o,
    input  bj_reg_rsp_t                                                            gate_reg_rsp_i,
    output bj_reg_req_t                                                            psfp_reg_req_o,
    input  bj_reg_rsp_t                                                            psfp_reg_rsp_i,
    // Time counter
    output bj_time_ctl_t                                                           time_ctl_o,
    input  bj_time_t                                                               time_i,
    // Statistics and events
    input  bj_rx_stat_t     [    NUM_STREAMS-1:0]                                  rx_stat_i,
    input  bj_tx_stat_t     [    NUM_STREAMS-1:0]                                  tx_stat_i,
    input  bj_commit_stat_t                                                        commit_stat_i,
    input  logic                                                                   ct_late_i,
    input  logic            [      NUM_PORTS-1:0][NUM_CLASSES-1:0]                 tail_drop_i,
    input  bj_psfp_stat_t                                                          psfp_stat_i,
    output logic                                                                   psfp_gap_o,
    input  bj_fdb_evt_t                                                            fdb_evt_i,
    input  bj_gate_evt_t                                                           gate_evt_i,
    input  bj_ts_evt_t      [  NUM_NET_PORTS-1:0]                                  ts_evt_i,
    // Status
    input  logic            [     CELL_CNT_W-1:0]                                  free_cells_i,
    input  logic            [     DESC_CNT_W-1:0]                                  free_desc_i,
    input  logic            [    NUM_STREAMS-1:0][ CELL_CNT_W-1:0]                 ctx_used_i,
    input  logic            [      NUM_PORTS-1:0][NUM_CLASSES-1:0][CELL_CNT_W-1:0] class_used_i,
    input  logic            [      NUM_PORTS-1:0][NUM_CLASSES-1:0][DESC_CNT_W-1:0] queue_frames_i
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
  logic rd_wait;
  logic rd_ack;
  logic [31:0] rd_ack_data;
  logic rd_ack_err;

  logic regs_wr_hit;
  logic regs_wr_err;
  logic regs_rd_hit;
  logic [31:0] regs_rd_data;
  logic table_wr_hit;
  logic table_wr_err;
  logic table_wr_hold;
  logic table_rd_hit;
  logic [31:0] table_rd_data;
  logic status_wr_hit;
  logic status_rd_hit;
  logic [31:0] status_rd_data;
  logic stats_wr_hit;
  logic stats_wr_err;
  logic stats_rd_hit;
  logic stats_rd_wait;
  logic stats_rd_ack;
  logic [31:0] stats_rd_data;
  logic ts_wr_hit;
  logic ts_wr_err;
  logic ts_rd_hit;
  logic [31:0] ts_rd_data;
  logic gate_wr_hit;
  logic gate_wr_hold;
  logic gate_wr_err;
  logic gate_rd_hit;
  logic gate_rd_ack;
  logic [31:0] gate_rd_data;
  logic gate_rd_err;
  logic psfp_wr_hit;
  logic psfp_wr_hold;
  logic psfp_wr_err;
  logic psfp_rd_hit;
  logic psfp_rd_ack;
  logic [31:0] psfp_rd_data;
  logic psfp_rd_err;

  logic tbl_done;
  logic tbl_err;
  logic rx_err_evt;
  logic rx_drop_evt;
  logic tx_err_evt;
  logic learn_drop_evt;
  logic fdb_set_full_evt;
  logic ts_push_evt;
  logic ts_overflow_evt;
  bj_gate_evt_t gate_evt_q;
  logic [NUM_IRQ-1:0] irq_set;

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
      .rd_err_i        (rd_err),
      .rd_wait_i       (rd_wait),
      .rd_ack_i        (rd_ack),
      .rd_ack_data_i   (rd_ack_data),
      .rd_ack_err_i    (rd_ack_err)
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
      .irq_set_i  (irq_set),
      .irq_o      (irq_o),
      .cfg_o      (cfg_o),
      .time_ctl_o (time_ctl_o),
      .time_i     (time_i),
      .ct_late_i  (ct_late_i)
  );

  bj_mgmt_table u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_i),
      .tbl_present_i  (tbl_present_i),
      .wr_req_i       (wr_req),
      .wr_en_i        (wr_en),
      .wr_word_i      (wr_word),
      .wr_data_i      (wr_data),
      .wr_strb_i      (wr_strb),
      .wr_hit_o       (table_wr_hit),
      .wr_err_o       (table_wr_err),
      .wr_hold_o      (table_wr_hold),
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

  bj_mgmt_status u_status (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_word_i     (wr_word),
      .wr_hit_o      (status_wr_hit),
      .rd_word_i     (rd_word),
      .rd_hit_o      (status_rd_hit),
      .rd_data_o     (status_rd_data),
      .free_cells_i  (free_cells_i),
      .free_desc_i   (free_desc_i),
      .ctx_used_i    (ctx_used_i),
      .class_used_i  (class_used_i),
      .queue_frames_i(queue_frames_i)
  );

  bj_mgmt_stats u_stats (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_en_i       (wr_en),
      .wr_word_i     (wr_word),
      .wr_data_i     (wr_data),
      .wr_strb_i     (wr_strb),
      .wr_hit_o      (stats_wr_hit),
      .wr_err_o      (stats_wr_err),
      .rd_en_i       (rd_en),
      .rd_word_i     (rd_word),
      .rd_hit_o      (stats_rd_hit),
      .rd_wait_o     (stats_rd_wait),
      .rd_ack_o      (stats_rd_ack),
      .rd_ack_data_o (stats_rd_data),
      .rx_stat_i     (rx_stat_i),
      .tx_stat_i     (tx_stat_i),
      .commit_stat_i (commit_stat_i),
      .tail_drop_i   (tail_drop_i),
      .psfp_stat_i   (psfp_stat_i),
      .fdb_evt_i     (fdb_evt_i),
      .rx_err_o      (rx_err_evt),
      .rx_drop_o     (rx_drop_evt),
      .tx_err_o      (tx_err_evt),
      .learn_drop_o  (learn_drop_evt),
      .fdb_set_full_o(fdb_set_full_evt),
      .psfp_gap_o    (psfp_gap_o)
  );

  bj_mgmt_ts u_ts (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_en_i   (wr_en),
      .wr_word_i (wr_word),
      .wr_data_i (wr_data),
      .wr_strb_i (wr_strb),
      .wr_hit_o  (ts_wr_hit),
      .wr_err_o  (ts_wr_err),
      .rd_en_i   (rd_en),
      .rd_word_i (rd_word),
      .rd_hit_o  (ts_rd_hit),
      .rd_data_o (ts_rd_data),
      .ts_evt_i  (ts_evt_i),
      .push_o    (ts_push_evt),
      .overflow_o(ts_overflow_evt)
  );

  bj_mgmt_fwd #(
      .BASE(REG_GATE_BASE),
      .LAST(REG_GATE_LAST)
  ) u_gate_fwd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_req_i     (wr_req),
      .wr_word_i    (wr_word),
      .wr_data_i    (wr_data),
      .wr_strb_i    (wr_strb),
      .wr_hit_o     (gate_wr_hit),
      .wr_hold_o    (gate_wr_hold),
      .wr_err_o     (gate_wr_err),
      .rd_en_i      (rd_en),
      .rd_word_i    (rd_word),
      .rd_hit_o     (gate_rd_hit),
      .rd_ack_o     (gate_rd_ack),
      .rd_ack_data_o(gate_rd_data),
      .rd_ack_err_o (gate_rd_err),
      .reg_req_o    (gate_reg_req_o),
      .reg_rsp_i    (gate_reg_rsp_i)
  );

  bj_mgmt_fwd #(
      .BASE(REG_PSFP_BASE),
      .LAST(REG_PSFP_LAST)
  ) u_psfp_fwd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_req_i     (wr_req),
      .wr_word_i    (wr_word),
      .wr_data_i    (wr_data),
      .wr_strb_i    (wr_strb),
      .wr_hit_o     (psfp_wr_hit),
      .wr_hold_o    (psfp_wr_hold),
      .wr_err_o     (psfp_wr_err),
      .rd_en_i      (rd_en),
      .rd_word_i    (rd_word),
      .rd_hit_o     (psfp_rd_hit),
      .rd_ack_o     (psfp_rd_ack),
      .rd_ack_data_o(psfp_rd_data),
      .rd_ack_err_o (psfp_rd_err),
      .reg_req_o    (psfp_reg_req_o),
      .reg_rsp_i    (psfp_reg_rsp_i)
  );

  // Interrupt sources, each a pulse one cycle after its event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) gate_evt_q <= '0;
    else gate_evt_q <= gate_evt_i;
  end

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_TBL_DONE] = tbl_done;
    irq_set[IRQ_TBL_ERR] = tbl_err;
    irq_set[IRQ_LEARN_DROP] = learn_drop_evt;
    irq_set[IRQ_FDB_SET_FULL] = fdb_set_full_evt;
    irq_set[IRQ_TS_AVAIL] = ts_push_evt;
    irq_set[IRQ_TS_OVERFLOW] = ts_overflow_evt;
    irq_set[IRQ_GATE_CHANGE_DONE] = gate_evt_q.change_done;
    irq_set[IRQ_GATE_CONFIG_ERR] = gate_evt_q.config_err;
    irq_set[IRQ_RX_ERR] = rx_err_evt;
    irq_set[IRQ_RX_DROP] = rx_drop_evt;
    irq_set[IRQ_TX_ERR] = tx_err_evt;
  end

  // Write responses and holds
  logic [6:0] wr_hits;

  assign wr_hits = {
    regs_wr_hit, table_wr_hit, status_wr_hit, stats_wr_hit, ts_wr_hit, gate_wr_hit, psfp_wr_hit
  };
  assign wr_hold = table_wr_hold || gate_wr_hold || psfp_wr_hold;
  assign wr_err = wr_hits == '0 || regs_wr_hit && regs_wr_err || table_wr_hit && table_wr_err ||
      status_wr_hit || stats_wr_hit && stats_wr_err || ts_wr_hit && ts_wr_err ||
      gate_wr_hit && gate_wr_err || psfp_wr_hit && psfp_wr_err;

  // Read responses, now or through the answer port
  logic [6:0] rd_hits;

  assign rd_hits = {
    regs_rd_hit, table_rd_hit, status_rd_hit, stats_rd_hit, ts_rd_hit, gate_rd_hit, psfp_rd_hit
  };
  assign rd_err = rd_hits == '0;
  assign rd_data = regs_rd_data | table_rd_data | status_rd_data | ts_rd_data;
  assign rd_wait = stats_rd_wait || gate_rd_hit || psfp_rd_hit;
  assign rd_ack = stats_rd_ack || gate_rd_ack || psfp_rd_ack;
  assign rd_ack_data = (stats_rd_ack ? stats_rd_data : '0) | (gate_rd_ack ? gate_rd_data : '0) |
      (psfp_rd_ack ? psfp_rd_data : '0);
  assign rd_ack_err = gate_rd_ack && gate_rd_err || psfp_rd_ack && psfp_rd_err;

  // Address map
  `BJ_ASSERT_I(one_read_owner, !rd_en || $onehot0(rd_hits))
  `BJ_ASSERT_I(one_write_owner, !wr_req || $onehot0(wr_hits))
  `BJ_ASSERT(one_answer, $onehot0({stats_rd_ack, gate_rd_ack, psfp_rd_ack}))

endmodule
