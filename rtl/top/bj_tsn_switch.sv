// Bojnice-TSN switch core: eight network ports and a management port around
// a shared cell buffer. Frames are cut into cells on receive while their
// headers pass the forwarding pipeline; commit joins the two and queues one
// descriptor per copy, and each port's transmit side reads the cells back.

`include "bj_assert.svh"

module bj_tsn_switch
  import bj_pkg::*;
(
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    // MAC service receive, per network port and side
    input  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             rx_tvalid_i,
    output logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             rx_tready_o,
    input  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0][DATA_W-1:0] rx_tdata_i,
    input  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0][KEEP_W-1:0] rx_tkeep_i,
    input  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             rx_tlast_i,
    input  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             rx_tuser_i,
    // MAC service transmit, per network port and side
    output logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             tx_tvalid_o,
    input  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             tx_tready_i,
    output logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0][DATA_W-1:0] tx_tdata_o,
    output logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0][KEEP_W-1:0] tx_tkeep_o,
    output logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             tx_tlast_o,
    output logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             tx_tuser_o,
    // MAC merge sublayer
    output logic           [NUM_NET_PORTS-1:0]                            hold_req_o,
    input  logic           [NUM_NET_PORTS-1:0]                            preempt_active_i,
    // Management port into the switch
    input  logic                                                          mgmt_rx_tvalid_i,
    output logic                                                          mgmt_rx_tready_o,
    input  logic           [  MGMT_DATA_W-1:0]                            mgmt_rx_tdata_i,
    input  logic           [  MGMT_KEEP_W-1:0]                            mgmt_rx_tkeep_i,
    input  logic                                                          mgmt_rx_tlast_i,
    input  logic                                                          mgmt_rx_tuser_i,
    input  bj_host_rx_sb_t                                                mgmt_rx_sb_i,
    // Management port out of the switch
    output logic                                                          mgmt_tx_tvalid_o,
    input  logic                                                          mgmt_tx_tready_i,
    output logic           [  MGMT_DATA_W-1:0]                            mgmt_tx_tdata_o,
    output logic           [  MGMT_KEEP_W-1:0]                            mgmt_tx_tkeep_o,
    output logic                                                          mgmt_tx_tlast_o,
    output logic                                                          mgmt_tx_tuser_o,
    output bj_host_tx_sb_t                                                mgmt_tx_sb_o,
    // AXI4-Lite slave
    input  logic           [  AXIL_ADDR_W-1:0]                            s_axil_awaddr_i,
    input  logic                                                          s_axil_awvalid_i,
    output logic                                                          s_axil_awready_o,
    input  logic           [             31:0]                            s_axil_wdata_i,
    input  logic           [              3:0]                            s_axil_wstrb_i,
    input  logic                                                          s_axil_wvalid_i,
    output logic                                                          s_axil_wready_o,
    output logic           [              1:0]                            s_axil_bresp_o,
    output logic                                                          s_axil_bvalid_o,
    input  logic                                                          s_axil_bready_i,
    input  logic           [  AXIL_ADDR_W-1:0]                            s_axil_araddr_i,
    input  logic                                                          s_axil_arvalid_i,
    output logic                                                          s_axil_arready_o,
    output logic           [             31:0]                            s_axil_rdata_o,
    output logic           [              1:0]                            s_axil_rresp_o,
    output logic                                                          s_axil_rvalid_o,
    input  logic                                                          s_axil_rready_i,
    output logic                                                          irq_o,
    // Observation of express eligibility, per network port
    output logic           [NUM_NET_PORTS-1:0]                            exp_eligible_o
);

  // Configuration, time and initialization
  bj_cfg_t cfg;
  bj_time_ctl_t time_ctl;
  bj_time_t time_now;
  logic init_done;
  logic bm_init_done;
  logic fwd_init_done;
  logic qm_init_done;
  logic psfp_init_done;
  logic gate_init_done;

  assign init_done = bm_init_done && fwd_init_done && qm_init_done && psfp_init_done &&
      gate_init_done;

  // Receive streams, indexed 2 x port + side
  logic [NUM_STREAMS-1:0] rx_valid;
  logic [NUM_STREAMS-1:0] rx_ready;
  bj_beat_t [NUM_STREAMS-1:0] rx_beat;
  bj_host_rx_sb_t [NUM_STREAMS-1:0] rx_host;
  bj_ts_t [NUM_STREAMS-1:0] rx_ts;

  // Buffer interfaces
  logic [NUM_STREAMS-1:0] alloc_valid;
  bj_cell_t [NUM_STREAMS-1:0] alloc_cell;
  logic [NUM_STREAMS-1:0] alloc_ready;
  logic [NUM_STREAMS-1:0] alloc_dry;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] adm_ok;
  logic [NUM_STREAMS-1:0] wr_valid;
  logic [NUM_STREAMS-1:0] wr_ready;
  bj_wr_req_t [NUM_STREAMS-1:0] wr_req;
  logic [NUM_STREAMS-1:0] rd_valid;
  logic [NUM_STREAMS-1:0] rd_ready;
  bj_rd_req_t [NUM_STREAMS-1:0] rd_req;
  logic [NUM_STREAMS-1:0] rd_rsp_valid;
  bj_cell_row_t [NUM_STREAMS-1:0] rd_rsp_row;
  logic disc_valid;
  logic disc_ready;
  bj_disc_req_t disc_req;

  // Headers, results and end records
  logic [NUM_STREAMS-1:0] hdr_valid;
  logic [NUM_STREAMS-1:0] hdr_ready;
  bj_hdr_t [NUM_STREAMS-1:0] hdr;
  logic res_valid;
  bj_fwd_res_t res;
  logic [NUM_STREAMS-1:0] end_valid;
  bj_end_t [NUM_STREAMS-1:0] end_rec;
  logic [NUM_STREAMS-1:0] retire;

  logic [NUM_STREAMS-1:0][COMMIT_CNT_W-1:0] pending;

  // Cut-through
  bj_ct_prog_t [NUM_PORTS-1:0] rx_ct_prog;
  bj_ct_prog_t [NUM_NET_PORTS-1:0] ct_prog;
  bj_ct_stream_t [NUM_PORTS-1:0] rx_ct_stream;
  bj_ct_stream_t [NUM_NET_PORTS-1:0] ct_stream;
  bj_ct_replay_t [NUM_PORTS-1:0] ct_replay;
  bj_ct_claim_t [NUM_NET_PORTS-1:0] ct_claim;
  logic [NUM_NET_PORTS-1:0] ct_idle;
  logic [NUM_FILTERS-1:0] ct_filter_hold;
  logic [NUM_SGATES-1:0] ct_gate_hold;
  logic [NUM_NET_PORTS-1:0] ct_enable;
  logic [NUM_NET_PORTS-1:0][NUM_CLASSES-1:0] ct_preempt;
  bj_speed_e [NUM_NET_PORTS-1:0] ct_speed;
  logic [NUM_NET_PORTS-1:0][NUM_CLASSES-1:0][TTC_W-1:0] ct_ttc;
  logic [NUM_NET_PORTS-1:0] ct_hdr_take;
  bj_cell_t [NUM_NET_PORTS-1:0] ct_hdr_head;

  // Queues
  logic enq_valid;
  logic enq_ready;
  bj_enq_req_t enq_req;
  logic enq_rsp_valid;
  logic [NUM_PORTS-1:0] enq_rsp_accept;
  logic link_done;
  bj_stream_t link_stream;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_valid;
  bj_desc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_desc;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pop;

  // Transmit streams, indexed 2 x port + side
  logic [NUM_STREAMS-1:0] tx_valid;
  logic [NUM_STREAMS-1:0] tx_ready;
  bj_beat_t [NUM_STREAMS-1:0] tx_beat;
  bj_host_tx_sb_t [NUM_STREAMS-1:0] tx_host;
  logic [NUM_PORTS-1:0] hold_req;
  logic [NUM_PORTS-1:0] exp_eligible;

  // Learning
  logic learn_valid;
  bj_learn_req_t learn_req;
  bj_fdb_evt_t fdb_evt;

  // Table bus; each unit answers its own targets and drives zero otherwise
  logic tbl_valid;
  logic tbl_ready;
  bj_tbl_req_t tbl_req;
  logic tbl_rsp_valid;
  bj_tbl_rsp_t tbl_rsp;
  logic fwd_tbl_ready;
  logic fwd_tbl_rsp_valid;
  bj_tbl_rsp_t fwd_tbl_rsp;
  logic psfp_tbl_ready;
  logic psfp_tbl_rsp_valid;
  bj_tbl_rsp_t psfp_tbl_rsp;
  logic gate_tbl_ready;
  logic gate_tbl_rsp_valid;
  bj_tbl_rsp_t gate_tbl_rsp;

  assign tbl_ready = fwd_tbl_ready || psfp_tbl_ready || gate_tbl_ready;
  assign tbl_rsp_valid = fwd_tbl_rsp_valid || psfp_tbl_rsp_valid || gate_tbl_rsp_valid;
  assign tbl_rsp = fwd_tbl_rsp | psfp_tbl_rsp | gate_tbl_rsp;

  // Per-stream filtering and policing
  logic psfp_look_valid;
  bj_sid_key_t psfp_look_key;
  logic psfp_look_dei;
  bj_psfp_look_t psfp_look;
  logic pol_valid;
  bj_police_req_t pol_req;
  logic pol_hold;
  logic pol_rsp_valid;
  bj_drop_e pol_drop;
  logic pol_yellow;
  bj_psfp_stat_t psfp_stat;
  logic psfp_gap;
  bj_sgate_t [NUM_SGATES-1:0] sgate;
  bj_reg_req_t psfp_reg_req;
  bj_reg_rsp_t psfp_reg_rsp;

  // Scheduled traffic
  bj_reg_req_t gate_reg_req;
  bj_reg_rsp_t gate_reg_rsp;
  bj_port_gate_t [NUM_NET_PORTS-1:0] port_gate;
  bj_gate_evt_t gate_evt;

  // Statistics and status
  bj_rx_stat_t [NUM_STREAMS-1:0] rx_stat;
  bj_tx_stat_t [NUM_STREAMS-1:0] tx_stat;
  bj_ts_evt_t [NUM_PORTS-1:0] ts_evt;
  bj_commit_stat_t commit_stat;
  logic ct_late;
  bj_ct_count_t [NUM_NET_PORTS-1:0] ct_count;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] tail_drop;
  logic [CELL_CNT_W-1:0] free_cells;
  logic [DESC_CNT_W-1:0] free_desc;
  logic [NUM_STREAMS-1:0][CELL_CNT_W-1:0] ctx_used;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][CELL_CNT_W-1:0] class_used;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][DESC_CNT_W-1:0] queue_frames;

  // Tables held by the units instantiated below, so management refuses the
  // others without a bus request
  localparam logic [NUM_TBL_TARGETS-1:0] FwdTables = NUM_TBL_TARGETS'(
      (1 << TBL_VLAN) | (1 << TBL_MCAST) | (1 << TBL_FDB));
  localparam logic [NUM_TBL_TARGETS-1:0] GateTables = NUM_TBL_TARGETS'(
      (1 << TBL_GCL) | (1 << TBL_SGCL));
  localparam logic [NUM_TBL_TARGETS-1:0] PsfpTables = NUM_TBL_TARGETS'(
      (1 << TBL_STREAM_ID) | (1 << TBL_FILTER) | (1 << TBL_METER));

  logic [NUM_TBL_TARGETS-1:0] tbl_present;

  assign tbl_present = FwdTables | GateTables | PsfpTables;

  // Management and time
  bj_mgmt u_mgmt (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done),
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
      .irq_o           (irq_o),
      .cfg_o           (cfg),
      .tbl_present_i   (tbl_present),
      .tbl_valid_o     (tbl_valid),
      .tbl_ready_i     (tbl_ready),
      .tbl_req_o       (tbl_req),
      .tbl_rsp_valid_i (tbl_rsp_valid),
      .tbl_rsp_i       (tbl_rsp),
      .gate_reg_req_o  (gate_reg_req),
      .gate_reg_rsp_i  (gate_reg_rsp),
      .psfp_reg_req_o  (psfp_reg_req),
      .psfp_reg_rsp_i  (psfp_reg_rsp),
      .time_ctl_o      (time_ctl),
      .time_i          (time_now),
      .rx_stat_i       (rx_stat),
      .tx_stat_i       (tx_stat),
      .commit_stat_i   (commit_stat),
      .ct_late_i       (ct_late),
      .tail_drop_i     (tail_drop),
      .psfp_stat_i     (psfp_stat),
      .psfp_gap_o      (psfp_gap),
      .fdb_evt_i       (fdb_evt),
      .gate_evt_i      (gate_evt),
      .ts_evt_i        (ts_evt[NUM_NET_PORTS-1:0]),
      .free_cells_i    (free_cells),
      .free_desc_i     (free_desc),
      .ctx_used_i      (ctx_used),
      .class_used_i    (class_used),
      .queue_frames_i  (queue_frames)
  );

  bj_time_gate u_time_gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctl_i          (time_ctl),
      .time_o         (time_now),
      .reg_req_i      (gate_reg_req),
      .reg_rsp_o      (gate_reg_rsp),
      .tbl_valid_i    (tbl_valid),
      .tbl_ready_o    (gate_tbl_ready),
      .tbl_req_i      (tbl_req),
      .tbl_rsp_valid_o(gate_tbl_rsp_valid),
      .tbl_rsp_o      (gate_tbl_rsp),
      .port_gate_o    (port_gate),
      .sgate_o        (sgate),
      .evt_o          (gate_evt),
      .init_done_o    (gate_init_done)
  );

  // Network port receive interfaces
  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_rx_net
    for (genvar s = 0; s < NUM_SIDES; s++) begin : g_side
      assign rx_valid[2*p+s] = rx_tvalid_i[p][s];
      assign rx_tready_o[p][s] = rx_ready[2*p+s];
      assign rx_beat[2*p+s] = '{
              data: rx_tdata_i[p][s],
              keep: rx_tkeep_i[p][s],
              last: rx_tlast_i[p][s],
              err: rx_tuser_i[p][s]
          };
      assign rx_host[2*p+s] = '0;
      assign rx_ts[2*p+s] = '0;
    end
  end

  // Management port receive, steered by class onto port 8's contexts
  bj_rx_gearbox u_rx_gearbox (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (init_done),
      .time_i       (time_now),
      .cfg_i        (cfg.port[MGMT_PORT]),
      .mgmt_tvalid_i(mgmt_rx_tvalid_i),
      .mgmt_tready_o(mgmt_rx_tready_o),
      .mgmt_tdata_i (mgmt_rx_tdata_i),
      .mgmt_tkeep_i (mgmt_rx_tkeep_i),
      .mgmt_tlast_i (mgmt_rx_tlast_i),
      .mgmt_tuser_i (mgmt_rx_tuser_i),
      .mgmt_sb_i    (mgmt_rx_sb_i),
      .rx_valid_o   (rx_valid[2*MGMT_PORT+:NUM_SIDES]),
      .rx_ready_i   (rx_ready[2*MGMT_PORT+:NUM_SIDES]),
      .rx_beat_o    (rx_beat[2*MGMT_PORT+:NUM_SIDES]),
      .rx_host_o    (rx_host[2*MGMT_PORT+:NUM_SIDES]),
      .rx_ts_o      (rx_ts[2*MGMT_PORT+:NUM_SIDES])
  );

  // Receive adapters
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rx
    bj_rx_adapter #(
        .PORT(p)
    ) u_rx_adapter (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .init_done_i  (init_done),
        .cfg_i        (cfg.port[p]),
        .time_i       (time_now),
        .rx_valid_i   (rx_valid[2*p+:NUM_SIDES]),
        .rx_ready_o   (rx_ready[2*p+:NUM_SIDES]),
        .rx_beat_i    (rx_beat[2*p+:NUM_SIDES]),
        .rx_host_i    (rx_host[2*p+:NUM_SIDES]),
        .rx_ts_i      (rx_ts[2*p+:NUM_SIDES]),
        .alloc_valid_i(alloc_valid[2*p+:NUM_SIDES]),
        .alloc_cell_i (alloc_cell[2*p+:NUM_SIDES]),
        .alloc_ready_o(alloc_ready[2*p+:NUM_SIDES]),
        .alloc_dry_i  (alloc_dry[2*p+:NUM_SIDES]),
        .adm_ok_i     (adm_ok[2*p+:NUM_SIDES]),
        .wr_valid_o   (wr_valid[2*p+:NUM_SIDES]),
        .wr_ready_i   (wr_ready[2*p+:NUM_SIDES]),
        .wr_req_o     (wr_req[2*p+:NUM_SIDES]),
        .hdr_valid_o  (hdr_valid[2*p+:NUM_SIDES]),
        .hdr_ready_i  (hdr_ready[2*p+:NUM_SIDES]),
        .hdr_o        (hdr[2*p+:NUM_SIDES]),
        .end_valid_o  (end_valid[2*p+:NUM_SIDES]),
        .end_o        (end_rec[2*p+:NUM_SIDES]),
        .retire_i     (retire[2*p+:NUM_SIDES]),
        .stat_o       (rx_stat[2*p+:NUM_SIDES]),
        .ct_replay_i  (ct_replay[p]),
        .ct_prog_o    (rx_ct_prog[p]),
        .ct_stream_o  (rx_ct_stream[p])
    );
  end

  // Replay requests. Every copy of a frame is claimed in the same cycle, so
  // one replay serves them all.
  always_comb begin
    ct_replay = '0;
    for (int i = 0; i < NUM_NET_PORTS; i++) begin
      for (int e = 0; e < NUM_NET_PORTS; e++) begin
        if (ct_claim[e].valid && 32'(ct_claim[e].ingress) == i) begin
          ct_replay[i].valid = 1'b1;
          ct_replay[i].tag   = ct_replay[i].tag | ct_claim[e].tag;
        end
      end
    end
  end

  // Cut-through inputs of commit, from the network ports
  assign ct_prog = rx_ct_prog[NUM_NET_PORTS-1:0];
  assign ct_stream = rx_ct_stream[NUM_NET_PORTS-1:0];

  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_ct_count
    assign ct_count[p] = ct_prog[p].count;
  end

  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_ct
    assign ct_enable[p]   = cfg.port[p].ct_enable;
    assign ct_preempt[p]  = cfg.port[p].preempt;
    assign ct_speed[p]    = cfg.port[p].speed;
    assign ct_ttc[p]      = port_gate[p].ttc;
    assign ct_hdr_take[p] = hdr_valid[2*p+SIDE_EXP] && hdr_ready[2*p+SIDE_EXP];
    assign ct_hdr_head[p] = hdr[2*p+SIDE_EXP].head;
  end

  // Shared cell buffer
  bj_buffer_manager u_buffer_manager (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_o   (bm_init_done),
      .cfg_i         (cfg),
      .alloc_valid_o (alloc_valid),
      .alloc_cell_o  (alloc_cell),
      .alloc_ready_i (alloc_ready),
      .alloc_dry_o   (alloc_dry),
      .adm_ok_o      (adm_ok),
      .wr_valid_i    (wr_valid),
      .wr_ready_o    (wr_ready),
      .wr_req_i      (wr_req),
      .rd_valid_i    (rd_valid),
      .rd_ready_o    (rd_ready),
      .rd_req_i      (rd_req),
      .rd_rsp_valid_o(rd_rsp_valid),
      .rd_rsp_row_o  (rd_rsp_row),
      .disc_valid_i  (disc_valid),
      .disc_ready_o  (disc_ready),
      .disc_req_i    (disc_req),
      .free_cells_o  (free_cells),
      .ctx_used_o    (ctx_used),
      .class_used_o  (class_used)
  );

  // Forwarding
  bj_fwd_pipeline u_fwd_pipeline (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (fwd_init_done),
      .cfg_i          (cfg),
      .hdr_valid_i    (hdr_valid),
      .hdr_ready_o    (hdr_ready),
      .hdr_i          (hdr),
      .res_valid_o    (res_valid),
      .res_o          (res),
      .tbl_valid_i      (tbl_valid),
      .tbl_ready_o      (fwd_tbl_ready),
      .tbl_req_i        (tbl_req),
      .tbl_rsp_valid_o  (fwd_tbl_rsp_valid),
      .tbl_rsp_o        (fwd_tbl_rsp),
      .psfp_look_valid_o(psfp_look_valid),
      .psfp_look_key_o  (psfp_look_key),
      .psfp_look_dei_o  (psfp_look_dei),
      .psfp_look_i      (psfp_look),
      .learn_valid_i    (learn_valid),
      .learn_i          (learn_req),
      .fdb_evt_o        (fdb_evt)
  );

  bj_psfp u_psfp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (psfp_init_done),
      .look_valid_i   (psfp_look_valid),
      .look_key_i     (psfp_look_key),
      .look_dei_i     (psfp_look_dei),
      .look_o         (psfp_look),
      .sgate_i        (sgate),
      .pol_valid_i    (pol_valid),
      .pol_req_i      (pol_req),
      .pol_hold_o     (pol_hold),
      .stat_gap_i     (psfp_gap),
      .pol_valid_o    (pol_rsp_valid),
      .pol_drop_o     (pol_drop),
      .pol_yellow_o   (pol_yellow),
      .stat_o         (psfp_stat),
      .ct_filter_hold_o(ct_filter_hold),
      .ct_gate_hold_o (ct_gate_hold),
      .tbl_valid_i    (tbl_valid),
      .tbl_ready_o    (psfp_tbl_ready),
      .tbl_req_i      (tbl_req),
      .tbl_rsp_valid_o(psfp_tbl_rsp_valid),
      .tbl_rsp_o      (psfp_tbl_rsp),
      .reg_req_i      (psfp_reg_req),
      .reg_rsp_o      (psfp_reg_rsp)
  );

  // Commit
  bj_commit u_commit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ct_enable_i     (ct_enable),
      .preempt_i       (ct_preempt),
      .speed_i         (ct_speed),
      .ttc_i           (ct_ttc),
      .ct_idle_i       (ct_idle),
      .psfp_filter_hold_i(ct_filter_hold),
      .psfp_gate_hold_i(ct_gate_hold),
      .hdr_take_i      (ct_hdr_take),
      .hdr_head_i      (ct_hdr_head),
      .ct_count_i      (ct_count),
      .ct_claim_o      (ct_claim),
      .ct_late_o       (ct_late),
      .res_valid_i     (res_valid),
      .res_i           (res),
      .end_valid_i     (end_valid),
      .end_i           (end_rec),
      .retire_o        (retire),
      .pending_o       (pending),
      .enq_valid_o     (enq_valid),
      .enq_ready_i     (enq_ready),
      .enq_req_o       (enq_req),
      .enq_rsp_valid_i (enq_rsp_valid),
      .enq_rsp_accept_i(enq_rsp_accept),
      .link_done_i     (link_done),
      .link_stream_i   (link_stream),
      .disc_valid_o    (disc_valid),
      .disc_ready_i    (disc_ready),
      .disc_req_o      (disc_req),
      .pol_valid_o     (pol_valid),
      .pol_req_o       (pol_req),
      .pol_hold_i      (pol_hold),
      .pol_valid_i     (pol_rsp_valid),
      .pol_drop_i      (pol_drop),
      .pol_yellow_i    (pol_yellow),
      .stat_o          (commit_stat),
      .learn_valid_o   (learn_valid),
      .learn_o         (learn_req)
  );

  // Class queues
  bj_queue_manager u_queue_manager (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (qm_init_done),
      .cfg_i           (cfg),
      .enq_valid_i     (enq_valid),
      .enq_ready_o     (enq_ready),
      .enq_req_i       (enq_req),
      .enq_rsp_valid_o (enq_rsp_valid),
      .enq_rsp_accept_o(enq_rsp_accept),
      .link_done_o     (link_done),
      .link_stream_o   (link_stream),
      .head_valid_o    (head_valid),
      .head_desc_o     (head_desc),
      .pop_i           (pop),
      .tail_drop_o     (tail_drop),
      .queue_frames_o  (queue_frames),
      .free_desc_o     (free_desc)
  );

  // The management port's gates are always open
  bj_port_gate_t [NUM_PORTS-1:0] tx_gate;

  assign tx_gate[NUM_NET_PORTS-1:0] = port_gate;
  assign tx_gate[MGMT_PORT] = '{open: '1, ttc: {NUM_CLASSES{TTC_NEVER}}, hold: 1'b0};

  // Transmit ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_tx
    logic preempt_active;
    bj_ct_claim_t ct_claim_port;
    logic ct_idle_port;

    if (p < NUM_NET_PORTS) begin : g_net
      assign preempt_active = preempt_active_i[p];
      assign ct_claim_port = ct_claim[p];
      assign ct_idle[p] = ct_idle_port;
    end else begin : g_mgmt
      logic unused_ct_idle;
      assign preempt_active = 1'b0;
      assign ct_claim_port = '0;
      assign unused_ct_idle = ct_idle_port;
    end

    bj_tx_port #(
        .PORT(p)
    ) u_tx_port (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .init_done_i     (init_done),
        .cfg_i           (cfg.port[p]),
        .port_gate_i     (tx_gate[p]),
        .hold_i          (cfg.port[p].sw_hold),
        .hold_req_o      (hold_req[p]),
        .preempt_active_i(preempt_active),
        .time_i          (time_now),
        .head_valid_i    (head_valid[p]),
        .head_desc_i     (head_desc[p]),
        .pop_o           (pop[p]),
        .rd_valid_o      (rd_valid[2*p+:NUM_SIDES]),
        .rd_ready_i      (rd_ready[2*p+:NUM_SIDES]),
        .rd_req_o        (rd_req[2*p+:NUM_SIDES]),
        .rd_rsp_valid_i  (rd_rsp_valid[2*p+:NUM_SIDES]),
        .rd_rsp_row_i    (rd_rsp_row[2*p+:NUM_SIDES]),
        .tx_valid_o      (tx_valid[2*p+:NUM_SIDES]),
        .tx_ready_i      (tx_ready[2*p+:NUM_SIDES]),
        .tx_beat_o       (tx_beat[2*p+:NUM_SIDES]),
        .tx_host_o       (tx_host[2*p+:NUM_SIDES]),
        .exp_eligible_o  (exp_eligible[p]),
        .tx_stat_o       (tx_stat[2*p+:NUM_SIDES]),
        .ts_evt_o        (ts_evt[p]),
        .ct_claim_i      (ct_claim_port),
        .ct_prog_i       (ct_prog),
        .ct_stream_i     (ct_stream),
        .ct_idle_o       (ct_idle_port)
    );
  end

  // Network port transmit interfaces
  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_tx_net
    for (genvar s = 0; s < NUM_SIDES; s++) begin : g_side
      assign tx_tvalid_o[p][s] = tx_valid[2*p+s];
      assign tx_ready[2*p+s] = tx_tready_i[p][s];
      assign tx_tdata_o[p][s] = tx_beat[2*p+s].data;
      assign tx_tkeep_o[p][s] = tx_beat[2*p+s].keep;
      assign tx_tlast_o[p][s] = tx_beat[2*p+s].last;
      assign tx_tuser_o[p][s] = tx_beat[2*p+s].err;
    end
  end

  assign hold_req_o = hold_req[NUM_NET_PORTS-1:0];
  assign exp_eligible_o = exp_eligible[NUM_NET_PORTS-1:0];

  // Management port transmit, both sides merged at frame boundaries
  bj_tx_gearbox u_tx_gearbox (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (init_done),
      .tx_valid_i   (tx_valid[2*MGMT_PORT+:NUM_SIDES]),
      .tx_ready_o   (tx_ready[2*MGMT_PORT+:NUM_SIDES]),
      .tx_beat_i    (tx_beat[2*MGMT_PORT+:NUM_SIDES]),
      .tx_host_i    (tx_host[2*MGMT_PORT+:NUM_SIDES]),
      .mgmt_tvalid_o(mgmt_tx_tvalid_o),
      .mgmt_tready_i(mgmt_tx_tready_i),
      .mgmt_tdata_o (mgmt_tx_tdata_o),
      .mgmt_tkeep_o (mgmt_tx_tkeep_o),
      .mgmt_tlast_o (mgmt_tx_tlast_o),
      .mgmt_tuser_o (mgmt_tx_tuser_o),
      .mgmt_sb_o    (mgmt_tx_sb_o)
  );

  // Top-level checks
  `BJ_ASSERT(TopNoRxReadyBeforeInit, !init_done |-> rx_ready == '0)
  `BJ_ASSERT(TopNoTxValidBeforeInit, !init_done |-> tx_valid == '0)
  `BJ_ASSERT(TopInitStays, init_done |=> init_done)
  `BJ_ASSERT_KNOWN(TopHoldKnown, hold_req_o)
  `BJ_ASSERT_KNOWN(TopIrqKnown, irq_o)
  `BJ_ASSERT(TopReplayOneTag,
             ct_claim[0].valid && ct_claim[1].valid && ct_claim[0].ingress == ct_claim[1].ingress
             |-> ct_claim[0].tag == ct_claim[1].tag)

  logic unused_ct;
  assign unused_ct = ^{rx_ct_prog[MGMT_PORT], rx_ct_stream[MGMT_PORT]};

  // Commit reads its pending counts itself, and its port serves the unit testbench
  logic unused_pending;
  assign unused_pending = ^pending;

  // Port 8 sends no timestamps
  logic unused_mgmt_ts;
  assign unused_mgmt_ts = ^ts_evt[MGMT_PORT];

endmodule
