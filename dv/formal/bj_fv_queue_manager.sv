// Formal harness of the queue manager (bj_queue_manager) with BJ_FORMAL: 2
// ports, 2 classes and 16 descriptor entries, so the pool runs dry after 12
// queued copies. Each handshake is answered once in the next cycle, accepts
// only destinations it asked for, flags a tail drop for every other one, and
// every queue's frame count equals the copies accepted less the copies
// popped.

module bj_fv_queue_manager
  import bj_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           enq_valid_i,
    input bj_enq_req_t                                    enq_req_i,
    input logic        [  NUM_PORTS-1:0][NUM_CLASSES-1:0] pop_i,
    input logic        [NUM_CLASSES-1:0][ CELL_CNT_W-1:0] cell_threshold_i,
    input logic        [NUM_CLASSES-1:0][ DESC_CNT_W-1:0] frame_threshold_i,
    input logic        [  NUM_PORTS-1:0][NUM_CLASSES-1:0] preempt_i,
    input logic        [ DESC_CNT_W-1:0]                  reserve_i
);

  localparam int PortCountW = $clog2(NUM_PORTS + 1);

  bj_cfg_t cfg;
  logic init_done;
  logic enq_ready;
  logic rsp_valid;
  logic [NUM_PORTS-1:0] rsp_accept;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_valid;
  bj_desc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_desc;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] tail_drop;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][DESC_CNT_W-1:0] queue_frames;
  logic [DESC_CNT_W-1:0] free_desc;

  always_comb begin
    cfg = '0;
    cfg.queue_cell_threshold = cell_threshold_i;
    cfg.queue_frame_threshold = frame_threshold_i;
    cfg.desc_reserve = reserve_i;
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p].preempt = preempt_i[p];
  end

  bj_queue_manager u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (init_done),
      .cfg_i           (cfg),
      .enq_valid_i     (enq_valid_i),
      .enq_ready_o     (enq_ready),
      .enq_req_i       (enq_req_i),
      .enq_rsp_valid_o (rsp_valid),
      .enq_rsp_accept_o(rsp_accept),
      .head_valid_o    (head_valid),
      .head_desc_o     (head_desc),
      .pop_i           (pop_i),
      .tail_drop_o     (tail_drop),
      .queue_frames_o  (queue_frames),
      .free_desc_o     (free_desc)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  logic enq_fire;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pop;

  assign enq_fire = enq_valid_i && enq_ready;
  assign pop = pop_i & head_valid;

  // Request held while it waits
  logic waiting_q;
  bj_enq_req_t waiting_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= enq_valid_i && !enq_ready;
    end
  end

  always_ff @(posedge clk_i) waiting_req_q <= enq_req_i;

  always_comb begin
    assume (rst_ni == started_q);
    assume (32'(enq_req_i.desc.qclass) < NUM_CLASSES);
    if (waiting_q) assume (enq_valid_i && enq_req_i == waiting_req_q);
  end

  // Copies per queue, counted from the accept answers
  logic fired_q;
  bj_class_t fired_class_q;
  logic [NUM_PORTS-1:0] fired_dest_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] arrive;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][DESC_CNT_W-1:0] count_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        arrive[p][c] = rsp_valid && rsp_accept[p] && fired_class_q == bj_class_t'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_q <= 1'b0;
      fired_class_q <= '0;
      fired_dest_q <= '0;
      count_q <= '0;
    end else begin
      fired_q <= enq_fire;
      if (enq_fire) begin
        fired_class_q <= enq_req_i.desc.qclass;
        fired_dest_q  <= enq_req_i.dest;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          count_q[p][c] <= count_q[p][c] + DESC_CNT_W'(arrive[p][c]) - DESC_CNT_W'(pop[p][c]);
        end
      end
    end
  end

  // A stored frame with an accepted copy in a preemptable queue leaves the
  // reserve free after all its copies are taken
  logic [NUM_PORTS-1:0] fired_preempt_q;
  logic [DESC_CNT_W-1:0] fired_reserve_q;
  logic fired_cut_q;

  always_ff @(posedge clk_i) begin
    if (enq_fire) begin
      for (int p = 0; p < NUM_PORTS; p++) fired_preempt_q[p] <= preempt_i[p][enq_req_i.desc.qclass];
      fired_reserve_q <= reserve_i;
      fired_cut_q <= enq_req_i.desc.cut;
    end
  end

  always_comb begin
    if (rst_ni && rsp_valid && !fired_cut_q && (rsp_accept & fired_preempt_q) != '0) begin
      assert (free_desc >= fired_reserve_q);
    end
  end

  // Checks
  always_comb begin
    if (rst_ni) begin
      assert (rsp_valid == fired_q);
      assert ((rsp_accept & ~(rsp_valid ? fired_dest_q : '0)) == '0);
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          assert (tail_drop[p][c] == (rsp_valid && fired_dest_q[p] && !rsp_accept[p] &&
                                      fired_class_q == bj_class_t'(c)));
          assert (queue_frames[p][c] == count_q[p][c] + DESC_CNT_W'(arrive[p][c]));
        end
      end
    end
  end

endmodule
