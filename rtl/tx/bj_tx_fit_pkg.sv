// Reference rule of length-aware gating, shared by the formal harness and
// the simulation checker of bj_tx_lag.

package bj_tx_fit_pkg;
  import bj_pkg::*;

  localparam int WireOctets = 20;
  localparam int CalcW = 48;

  // The rule at twice the rate, so 2.5 Gb/s stays whole:
  // (L' + 20) * 16 <= (ttc - latency) * 2R. The class lanes take 32 ns of
  // latency and the side lanes 10 ns.
  function automatic logic fits(input logic [LEN_W-1:0] len, input bj_edit_e edit,
                                input logic [TTC_W-1:0] ttc, input bj_speed_e speed,
                                input int latency_ns);
    logic [CalcW-1:0] sent;
    logic [CalcW-1:0] rate2;
    logic [CalcW-1:0] latency;
    latency = CalcW'(latency_ns);
    if (len == '0) sent = CalcW'(MAX_FRAME_OCTETS);
    else if (edit == EDIT_PUSH) sent = CalcW'(len) + CalcW'(4);
    else if (edit == EDIT_POP && 32'(len) < MIN_FRAME_OCTETS + 4) sent = CalcW'(MIN_FRAME_OCTETS);
    else if (edit == EDIT_POP) sent = CalcW'(len) - CalcW'(4);
    else sent = CalcW'(len);
    case (speed)
      SPEED_1G:  rate2 = CalcW'(2);
      SPEED_2G5: rate2 = CalcW'(5);
      SPEED_10G: rate2 = CalcW'(20);
      default:   rate2 = CalcW'(50);
    endcase
    return CalcW'(ttc) >= latency &&
        (sent + CalcW'(WireOctets)) * CalcW'(16) <= (CalcW'(ttc) - latency) * rate2;
  endfunction

endpackage
