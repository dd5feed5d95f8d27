// Formal harness of length-aware gating (bj_tx_lag) with BJ_FORMAL (2
// classes). Time to close, speed and front entries are free, a front entry
// changes only where bj_tx_port flags it, and whenever a class reads fresh
// its fit must equal the exact rule: the wire time rounded up to whole ns,
// plus 32 ns, is at most the time to close three cycles earlier. The frame
// and class of each side change freely in every cycle, and each side's fit
// must equal the same rule with 10 ns, on the inputs of three cycles before.

module bj_fv_tx_lag
  import bj_pkg::*;
  import bj_tx_fit_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input bj_speed_e                              speed_i,
    input logic      [NUM_CLASSES-1:0][LEN_W-1:0] len_i,
    input bj_edit_e  [NUM_CLASSES-1:0]            edit_i,
    input logic      [NUM_CLASSES-1:0]            change_i,
    input logic      [NUM_CLASSES-1:0][TTC_W-1:0] ttc_i,
    input logic      [  NUM_SIDES-1:0][LEN_W-1:0] side_len_i,
    input bj_edit_e  [  NUM_SIDES-1:0]            side_edit_i,
    input bj_class_t [  NUM_SIDES-1:0]            side_class_i
);

  localparam int Stages = 3;
  localparam int ClassLatencyNs = 32;
  localparam int SideLatencyNs = 10;

  bj_desc_t [NUM_CLASSES-1:0] front_desc;
  logic [NUM_CLASSES-1:0] fresh;
  logic [NUM_CLASSES-1:0] fit;
  logic [NUM_CLASSES-1:0][35:0] cost;
  bj_desc_t [NUM_SIDES-1:0] side_desc;
  logic [NUM_SIDES-1:0] side_fit;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      front_desc[c] = '0;
      front_desc[c].len = len_i[c];
      front_desc[c].edit = edit_i[c];
    end
    for (int s = 0; s < NUM_SIDES; s++) begin
      side_desc[s] = '0;
      side_desc[s].len = side_len_i[s];
      side_desc[s].edit = side_edit_i[s];
    end
  end

  bj_tx_lag u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .speed_i       (speed_i),
      .front_desc_i  (front_desc),
      .front_change_i(change_i),
      .front_valid_i ('1),
      .ttc_i         (ttc_i),
      .fresh_o       (fresh),
      .fit_o         (fit),
      .cost_o        (cost),
      .side_desc_i   (side_desc),
      .side_class_i  (side_class_i),
      .side_fit_o    (side_fit)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Inputs of the last three cycles
  logic [Stages-1:0] known_q;
  logic [Stages-1:0][NUM_CLASSES-1:0][TTC_W-1:0] ttc_past_q;
  bj_speed_e [Stages-1:0] speed_past_q;
  logic [NUM_CLASSES-1:0][LEN_W-1:0] len_q;
  bj_edit_e [NUM_CLASSES-1:0] edit_q;
  logic [NUM_CLASSES-1:0] change_q;
  logic [Stages-1:0][NUM_CLASSES-1:0] change_past_q;
  logic [Stages-1:0][NUM_SIDES-1:0][LEN_W-1:0] side_len_past_q;
  bj_edit_e [Stages-1:0][NUM_SIDES-1:0] side_edit_past_q;
  bj_class_t [Stages-1:0][NUM_SIDES-1:0] side_class_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
      change_q <= '0;
      change_past_q <= '0;
    end else begin
      known_q <= {known_q[Stages-2:0], 1'b1};
      change_q <= change_i;
      change_past_q <= {change_past_q[Stages-2:0], change_i};
    end
  end

  always_ff @(posedge clk_i) begin
    ttc_past_q <= {ttc_past_q[Stages-2:0], ttc_i};
    speed_past_q <= {speed_past_q[Stages-2:0], speed_i};
    len_q <= len_i;
    edit_q <= edit_i;
    side_len_past_q <= {side_len_past_q[Stages-2:0], side_len_i};
    side_edit_past_q <= {side_edit_past_q[Stages-2:0], side_edit_i};
    side_class_past_q <= {side_class_past_q[Stages-2:0], side_class_i};
  end

  // Stored frames are at most 9,216 octets, and a front entry stays put
  // unless the cycle before flagged a change. A side's class is one of the
  // port's classes.
  always_comb begin
    assume (rst_ni == started_q);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      assume (32'(len_i[c]) <= MAX_FRAME_OCTETS);
      if (rst_ni && !change_q[c]) assume (len_i[c] == len_q[c] && edit_i[c] == edit_q[c]);
    end
    for (int s = 0; s < NUM_SIDES; s++) begin
      assume (32'(side_len_i[s]) <= MAX_FRAME_OCTETS);
      assume (32'(side_class_i[s]) < NUM_CLASSES);
    end
  end

  always_comb begin
    if (rst_ni && known_q[Stages-1]) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (len_i[c] != '0) begin
          assert (fresh[c] == (change_past_q[0][c] == 1'b0 && change_past_q[1][c] == 1'b0 &&
                               change_past_q[2][c] == 1'b0));
        end
        if (fresh[c]) begin
          assert (fit[c] == fits(len_i[c], edit_i[c], ttc_past_q[Stages-1][c],
                                 speed_past_q[Stages-1], ClassLatencyNs));
        end
      end
      for (int s = 0; s < NUM_SIDES; s++) begin
        assert (side_fit[s] == fits(side_len_past_q[Stages-1][s], side_edit_past_q[Stages-1][s],
                                    ttc_past_q[Stages-1][side_class_past_q[Stages-1][s]],
                                    speed_past_q[Stages-1], SideLatencyNs));
      end
    end
  end

endmodule
