// Length-aware gating and frame cost of the front frame of every class. The
// check runs three cycles ahead of selection, so it sees the time to close of
// three cycles before and the sent length of the current front entry. After a
// class's front entry changes, its results are held invalid until the new
// entry has gone through all three stages. A cut-through entry (length 0)
// always counts the longest frame, so its check runs in a lane of its own
// that never goes stale and the entry can start the cycle it reaches the
// front.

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
    output logic      [NUM_CLASSES-1:0][CostW-1:0] cost_o
);

  localparam logic [TTC_W-1:0] LatencyNs = TTC_W'(32);
  localparam int WireOctets = 20;
  localparam int MarginW = 17;
  localparam int ScaledW = MarginW + 5;
  localparam int WireW = LEN_W + 5;
  localparam int CostMulW = LEN_W + 10;
  localparam int Stages = 3;

  logic [NUM_CLASSES-1:0][LEN_W-1:0] sent_len;
  logic [NUM_CLASSES-1:0][TTC_W-1:0] margin;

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

  // Longest frame on the wire, scaled as in stage 2, and its cost
  localparam int MaxWire = MAX_FRAME_OCTETS + WireOctets;
  localparam logic [CostMulW-1:0] MaxCostMul = CostMulW'(MaxWire * 625);

  function automatic logic [WireW-1:0] max_wire_scaled(input bj_speed_e speed);
    case (speed)
      SPEED_1G:  return WireW'(MaxWire * 8);
      SPEED_2G5: return WireW'(MaxWire * 16);
      SPEED_10G: return WireW'(MaxWire * 4);
      default:   return WireW'(MaxWire * 8);
    endcase
  endfunction

  // Sent length from the descriptor length and the edit
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (front_desc_i[c].len == '0) begin
        sent_len[c] = LEN_W'(MAX_FRAME_OCTETS);
      end else begin
        case (front_desc_i[c].edit)
          EDIT_PUSH: sent_len[c] = front_desc_i[c].len + LEN_W'(4);
          EDIT_POP: begin
            if (front_desc_i[c].len < LEN_W'(MIN_FRAME_OCTETS + 4)) begin
              sent_len[c] = LEN_W'(MIN_FRAME_OCTETS);
            end else begin
              sent_len[c] = front_desc_i[c].len - LEN_W'(4);
            end
          end
          default:   sent_len[c] = front_desc_i[c].len;
        endcase
      end
      margin[c] = ttc_i[c] - LatencyNs;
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
        if (ttc_i[c] < LatencyNs) margin_q[c] <= '0;
        else if (margin[c] > TTC_W'({MarginW{1'b1}})) margin_q[c] <= '1;
        else margin_q[c] <= MarginW'(margin[c]);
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
      max_wire_q <= max_wire_scaled(speed_q);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        case (speed_q)
          SPEED_1G: begin
            scaled_margin_q[c] <= ScaledW'(margin_q[c]);
            scaled_wire_q[c]   <= WireW'(wire_len_q[c]) << 3;
          end
          SPEED_2G5: begin
            scaled_margin_q[c] <= (ScaledW'(margin_q[c]) << 2) + ScaledW'(margin_q[c]);
            scaled_wire_q[c]   <= WireW'(wire_len_q[c]) << 4;
          end
          SPEED_10G: begin
            scaled_margin_q[c] <= (ScaledW'(margin_q[c]) << 2) + ScaledW'(margin_q[c]);
            scaled_wire_q[c]   <= WireW'(wire_len_q[c]) << 2;
          end
          default: begin
            scaled_margin_q[c] <= (ScaledW'(margin_q[c]) << 4) + (ScaledW'(margin_q[c]) << 3)
                + ScaledW'(margin_q[c]);
            scaled_wire_q[c] <= WireW'(wire_len_q[c]) << 3;
          end
        endcase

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
