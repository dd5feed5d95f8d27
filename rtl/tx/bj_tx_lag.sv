// Length-aware gating and frame cost of the front frame of every class. The
// check runs three cycles ahead of selection, so it sees the time to close of
// three cycles before and the sent length of the current front entry. After a
// class's front entry changes, its results are held invalid until the new
// entry has gone through all three stages. A cut-through entry (length 0)
// always counts the longest frame, so its check runs in a lane of its own
// that never goes stale and the entry can start the cycle it reaches the
// front. Each side also checks its selected frame every cycle, for a first
// beat kept back past the time the selection's check allows for. That check
// asks only that the frame end by the close, so its margin covers just its
// own three stages.

`include "bj_assert.svh"

module bj_tx_lag
  import bj_pkg::*;
#(
    localparam int CostW = 36
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  bj_speed_e                              speed_i,
    input  bj_desc_t  [NUM_CLASSES-1:0]            front_desc_i,
    input  logic      [NUM_CLASSES-1:0]            front_change_i,
    // Read by the checks only
    input  logic      [NUM_CLASSES-1:0]            front_valid_i,
    input  logic      [NUM_CLASSES-1:0][TTC_W-1:0] ttc_i,
    output logic      [NUM_CLASSES-1:0]            fresh_o,
    output logic      [NUM_CLASSES-1:0]            fit_o,
    output logic      [NUM_CLASSES-1:0][CostW-1:0] cost_o,
    // Frame and class of each side, from the cycle after its selection
    input  bj_desc_t  [  NUM_SIDES-1:0]            side_desc_i,
    input  bj_class_t [  NUM_SIDES-1:0]            side_class_i,
    output logic      [  NUM_SIDES-1:0]            side_fit_o
);

  localparam logic [TTC_W-1:0] LatencyNs = TTC_W'(32);
  localparam logic [TTC_W-1:0] SideLatencyNs = TTC_W'(10);
  localparam int WireOctets = 20;
  localparam int MarginW = 17;
  localparam int ScaledW = MarginW + 5;
  localparam int WireW = LEN_W + 5;
  localparam int CostMulW = LEN_W + 10;
  localparam int Stages = 3;

  logic [NUM_CLASSES-1:0][LEN_W-1:0] sent_len;

  // Stage 1: margin before the close and octets on the wire
  logic [NUM_CLASSES-1:0][MarginW-1:0] margin_q;
  logic [NUM_CLASSES-1:0][LEN_W-1:0] wire_len_q;
  bj_speed_e speed_q;

  // Stage 2: both sides of the comparison scaled by the port speed
  logic [NUM_CLASSES-1:0][ScaledW-1:0] scaled_margin_q;
  logic [NUM_CLASSES-1:0][WireW-1:0] scaled_wire_q;
  logic [NUM_CLASSES-1:0][CostMulW-1:0] cost_mul_q;

  // Stage 3: results
  logic [NUM_CLASSES-1:0] fit_q;
  logic [NUM_CLASSES-1:0][CostMulW-1:0] cost_q;
  logic [NUM_CLASSES-1:0][Stages-1:0] stale_q;
  logic [NUM_CLASSES-1:0] fit_max_q;
  logic [WireW-1:0] max_wire_q;
  logic [NUM_CLASSES-1:0] fresh_front;

  // Side lanes
  logic [NUM_SIDES-1:0][MarginW-1:0] side_margin_q;
  logic [NUM_SIDES-1:0][LEN_W-1:0] side_wire_q;
  logic [NUM_SIDES-1:0][ScaledW-1:0] side_scaled_margin_q;
  logic [NUM_SIDES-1:0][WireW-1:0] side_scaled_wire_q;
  logic [NUM_SIDES-1:0] side_fit_q;

  // Longest frame on the wire, scaled as in stage 2, and its cost
  localparam int MaxWire = MAX_FRAME_OCTETS + WireOctets;
  localparam logic [CostMulW-1:0] MaxCostMul = CostMulW'(MaxWire * 625);

  function automatic logic [LEN_W-1:0] sent_length(input logic [LEN_W-1:0] len,
                                                   input bj_edit_e edit);
    if (len == '0) return LEN_W'(MAX_FRAME_OCTETS);
    case (edit)
      EDIT_PUSH: return len + LEN_W'(4);
      EDIT_POP:  return (len < LEN_W'(MIN_FRAME_OCTETS + 4)) ? LEN_W'(MIN_FRAME_OCTETS)
                     : len - LEN_W'(4);
      default:   return len;
    endcase
  endfunction

  function automatic logic [WireW-1:0] wire_scaled(input logic [LEN_W-1:0] wire_len,
                                                   input bj_speed_e speed);
    case (speed)
      SPEED_1G:  return WireW'(wire_len) << 3;
      SPEED_2G5: return WireW'(wire_len) << 4;
      SPEED_10G: return WireW'(wire_len) << 2;
      default:   return WireW'(wire_len) << 3;
    endcase
  endfunction

  // Time left before the close, less the check's latency, saturated
  function automatic logic [MarginW-1:0] margin_of(input logic [TTC_W-1:0] ttc,
                                                   input logic [TTC_W-1:0] latency);
    logic [TTC_W-1:0] margin;
    margin = ttc - latency;
    if (ttc < latency) return '0;
    if (margin > TTC_W'({MarginW{1'b1}})) return '1;
    return MarginW'(margin);
  endfunction

  function automatic logic [ScaledW-1:0] margin_scaled(input logic [MarginW-1:0] margin,
                                                       input bj_speed_e speed);
    case (speed)
      SPEED_1G: return ScaledW'(margin);
      SPEED_2G5, SPEED_10G: return (ScaledW'(margin) << 2) + ScaledW'(margin);
      default: return (ScaledW'(margin) << 4) + (ScaledW'(margin) << 3) + ScaledW'(margin);
    endcase
  endfunction

  // Sent length from the descriptor length and the edit
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      sent_len[c] = sent_length(front_desc_i[c].len, front_desc_i[c].edit);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      margin_q   <= '0;
      wire_len_q <= '0;
      speed_q    <= SPEED_25G;
    end else begin
      speed_q <= speed_i;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        wire_len_q[c] <= sent_len[c] + LEN_W'(WireOctets);
        margin_q[c] <= margin_of(ttc_i[c], LatencyNs);
      end
    end
  end

  // The frame fits when ceil((L' + 20) * 8 / R) <= margin, which for an
  // integer margin is (L' + 20) * 8 <= margin * R. We scale both sides to
  // integers, which keeps the comparison exact without a divide.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_margin_q <= '0;
      scaled_wire_q   <= '0;
      cost_mul_q      <= '0;
      max_wire_q      <= '0;
    end else begin
      max_wire_q <= wire_scaled(LEN_W'(MaxWire), speed_q);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        scaled_wire_q[c] <= wire_scaled(wire_len_q[c], speed_q);
        scaled_margin_q[c] <= margin_scaled(margin_q[c], speed_q);

        // 625 x, the cost is this times 4096 (8 bits per octet, 320,000 units per bit)
        cost_mul_q[c] <= (CostMulW'(wire_len_q[c]) << 9) + (CostMulW'(wire_len_q[c]) << 6)
            + (CostMulW'(wire_len_q[c]) << 5) + (CostMulW'(wire_len_q[c]) << 4)
            + CostMulW'(wire_len_q[c]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_q     <= '0;
      fit_max_q <= '0;
      cost_q    <= '0;
      stale_q   <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        fit_q[c]   <= ScaledW'(scaled_wire_q[c]) <= scaled_margin_q[c];
        fit_max_q[c] <= ScaledW'(max_wire_q) <= scaled_margin_q[c];
        cost_q[c]  <= cost_mul_q[c];
        stale_q[c] <= {stale_q[c][Stages-2:0], front_change_i[c]};
      end
    end
  end

  // A side's frame goes through the same three stages against the time to
  // close of its own class, with 10 ns for the 9.4 ns of the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_margin_q        <= '0;
      side_wire_q          <= '0;
      side_scaled_margin_q <= '0;
      side_scaled_wire_q   <= '0;
      side_fit_q           <= '0;
    end else begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        side_margin_q[s] <= margin_of(ttc_i[side_class_i[s]], SideLatencyNs);
        side_wire_q[s] <= sent_length(side_desc_i[s].len, side_desc_i[s].edit) + LEN_W'(WireOctets);
        side_scaled_margin_q[s] <= margin_scaled(side_margin_q[s], speed_q);
        side_scaled_wire_q[s] <= wire_scaled(side_wire_q[s], speed_q);
        side_fit_q[s] <= ScaledW'(side_scaled_wire_q[s]) <= side_scaled_margin_q[s];
      end
    end
  end

  assign side_fit_o = side_fit_q;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_out
    assign fresh_front[c] = stale_q[c] == '0;
    assign fresh_o[c] = fresh_front[c] || front_desc_i[c].len == '0;
    assign fit_o[c]   = front_desc_i[c].len == '0 ? fit_max_q[c] : fit_q[c];
    assign cost_o[c]  = front_desc_i[c].len == '0 ? {MaxCostMul, 12'd0} : {cost_q[c], 12'd0};
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_check
    `BJ_ASSERT(LagStaleAfterChange, front_change_i[c] |=> !fresh_front[c] [* Stages])
    // An empty entry keeps an unreset descriptor whose length can wrap L' + 20
    // to zero, so the check only covers results of a held entry
    `BJ_ASSERT(LagNeverFitsClosed,
               $past(front_valid_i[c], Stages) && $past(ttc_i[c], Stages) == '0 |-> !fit_o[c])
  end
  `BJ_ASSERT_KNOWN(LagFreshKnown, fresh_o)

endmodule
