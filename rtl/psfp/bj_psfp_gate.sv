// Stream gate closures and octet limits, with their registers. A frame that
// reaches its gate at commit is checked against the closures and the octet
// count of the current interval in one cycle, so frames of one gate can
// follow each other every cycle without forwarding.

`include "bj_assert.svh"

module bj_psfp_gate
  import bj_pkg::*;
  import bj_psfp_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  bj_sgate_t   [NUM_SGATES-1:0] sgate_i,
    // Frame, checked one cycle later
    input  logic                         valid_i,
    input  logic        [   SGATE_W-1:0] gate_i,
    input  logic        [     LEN_W-1:0] len_i,
    input  logic                         closed_i,
    output logic                         drop_o,
    // Gates whose frames must not cut through
    output logic        [NUM_SGATES-1:0] ct_hold_o,
    // Register region
    input  bj_reg_req_t                  reg_req_i,
    output bj_reg_rsp_t                  reg_rsp_o
);

  localparam int OffsetW = 10;
  localparam int RoomW = OCTET_W + 1;

  typedef enum logic [1:0] {
    GATE_REG_CTRL      = 2'd0,
    GATE_REG_OCTET_MAX = 2'd1,
    GATE_REG_STATUS    = 2'd2,
    GATE_REG_OCTETS    = 2'd3
  } bj_gate_reg_e;

  logic [NUM_SGATES-1:0] close_invalid_q;
  logic [NUM_SGATES-1:0] close_octets_q;
  logic [NUM_SGATES-1:0][OCTET_W-1:0] octet_max_q;
  logic [NUM_SGATES-1:0] closed_invalid_q;
  logic [NUM_SGATES-1:0] closed_octets_q;
  logic [NUM_SGATES-1:0][OCTET_W-1:0] octets_q;

  // Check stage inputs; the room left after this frame is found here
  logic chk_valid_q;
  logic [SGATE_W-1:0] chk_gate_q;
  logic [LEN_W-1:0] chk_len_q;
  logic chk_closed_q;
  logic chk_limit_q;
  logic [RoomW-1:0] chk_room_q;

  always_ff @(posedge clk_i) begin
    chk_gate_q   <= gate_i;
    chk_len_q    <= len_i;
    chk_closed_q <= closed_i;
    chk_limit_q  <= octet_max_q[gate_i] != '0;
    chk_room_q   <= RoomW'(octet_max_q[gate_i]) - RoomW'(len_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) chk_valid_q <= 1'b0;
    else chk_valid_q <= valid_i;
  end

  // Check
  logic [OCTET_W-1:0] count;
  logic [OCTET_W:0] count_sum;
  logic held_closed;
  logic over;
  logic set_invalid;
  logic set_octets;
  logic add_octets;

  assign count = octets_q[chk_gate_q];
  assign count_sum = {1'b0, count} + (OCTET_W + 1)'(chk_len_q);
  assign held_closed = closed_invalid_q[chk_gate_q] || closed_octets_q[chk_gate_q];
  assign over = chk_limit_q && (chk_room_q[RoomW-1] || RoomW'(count) > chk_room_q);
  assign drop_o = chk_valid_q && (chk_closed_q || held_closed || over);
  assign set_invalid = chk_valid_q && chk_closed_q && close_invalid_q[chk_gate_q];
  assign set_octets = chk_valid_q && !chk_closed_q && !held_closed && over &&
      close_octets_q[chk_gate_q];
  assign add_octets = chk_valid_q && !drop_o;

  // Register access
  logic [AXIL_ADDR_W-1:0] reg_addr;
  logic mapped;
  logic [SGATE_W-1:0] reg_gate;
  bj_gate_reg_e reg_sel;
  logic [OCTET_W-1:0] bit_mask;
  logic reg_write;
  logic [NUM_SGATES-1:0] clear_invalid;
  logic [NUM_SGATES-1:0] clear_octets;

  assign reg_addr = {reg_req_i.word, 2'b00};
  assign mapped = reg_addr >= REG_PSFP_BASE &&
      reg_addr < REG_PSFP_BASE + AXIL_ADDR_W'(NUM_SGATES * 16);
  assign reg_gate = reg_addr[OffsetW-1:4];
  assign reg_sel = bj_gate_reg_e'(reg_addr[3:2]);
  assign reg_write = reg_req_i.wr && mapped && reg_sel != GATE_REG_OCTETS;

  always_comb begin
    for (int b = 0; b < OCTET_W / 8; b++) bit_mask[8*b+:8] = {8{reg_req_i.strb[b]}};
  end

  always_comb begin
    clear_invalid = '0;
    clear_octets  = '0;
    if (reg_write && reg_sel == GATE_REG_STATUS) begin
      clear_invalid[reg_gate] = reg_req_i.wdata[0] && bit_mask[0];
      clear_octets[reg_gate]  = reg_req_i.wdata[1] && bit_mask[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_invalid_q <= '0;
      close_octets_q <= '0;
      octet_max_q <= '0;
    end else if (reg_write) begin
      if (reg_sel == GATE_REG_CTRL && bit_mask[0]) begin
        close_invalid_q[reg_gate] <= reg_req_i.wdata[0];
        close_octets_q[reg_gate]  <= reg_req_i.wdata[1];
      end
      if (reg_sel == GATE_REG_OCTET_MAX) begin
        octet_max_q[reg_gate] <= (octet_max_q[reg_gate] & ~bit_mask) |
            (reg_req_i.wdata[OCTET_W-1:0] & bit_mask);
      end
    end
  end

  // Closures, where a closure in the cycle of a reopening write stays set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_invalid_q <= '0;
      closed_octets_q  <= '0;
    end else begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        if (set_invalid && chk_gate_q == SGATE_W'(g)) closed_invalid_q[g] <= 1'b1;
        else if (clear_invalid[g]) closed_invalid_q[g] <= 1'b0;
        if (set_octets && chk_gate_q == SGATE_W'(g)) closed_octets_q[g] <= 1'b1;
        else if (clear_octets[g]) closed_octets_q[g] <= 1'b0;
      end
    end
  end

  // Octet counts; a tick wins over a frame counted in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      octets_q <= '0;
    end else begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        if (sgate_i[g].tick) begin
          octets_q[g] <= '0;
        end else if (add_octets && chk_gate_q == SGATE_W'(g)) begin
          octets_q[g] <= count_sum[OCTET_W] ? '1 : count_sum[OCTET_W-1:0];
        end
      end
    end
  end

  // A gate with an octet limit, a closure on invalid frames or a held closure
  // can discard a frame at its end record, after a cut-through frame has
  // started. We make such frames store and forward instead.
  logic [NUM_SGATES-1:0] ct_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ct_hold_q <= '0;
    end else begin
      for (int g = 0; g < NUM_SGATES; g++) begin
        ct_hold_q[g] <= octet_max_q[g] != '0 || close_invalid_q[g] || closed_invalid_q[g] ||
            closed_octets_q[g];
      end
    end
  end

  assign ct_hold_o = ct_hold_q;

  // Answer one cycle after the request
  bj_reg_rsp_t rsp_q;
  logic [31:0] read_data;

  always_comb begin
    read_data = '0;
    case (reg_sel)
      GATE_REG_CTRL: read_data[1:0] = {close_octets_q[reg_gate], close_invalid_q[reg_gate]};
      GATE_REG_OCTET_MAX: read_data[OCTET_W-1:0] = octet_max_q[reg_gate];
      GATE_REG_STATUS: read_data[1:0] = {closed_octets_q[reg_gate], closed_invalid_q[reg_gate]};
      default: read_data[OCTET_W-1:0] = octets_q[reg_gate];
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ack <= reg_req_i.wr || reg_req_i.rd;
      rsp_q.err   <= (reg_req_i.wr || reg_req_i.rd) && !mapped ||
          reg_req_i.wr && mapped && reg_sel == GATE_REG_OCTETS;
      rsp_q.rdata <= reg_req_i.rd && mapped ? read_data : '0;
    end
  end

  assign reg_rsp_o = rsp_q;

  // The sgate state is only used here for its ticks
  logic unused_sgate;
  always_comb begin
    unused_sgate = 1'b0;
    for (int g = 0; g < NUM_SGATES; g++) begin
      unused_sgate = unused_sgate ^ sgate_i[g].open ^ sgate_i[g].ipv_valid ^ (^sgate_i[g].ipv);
    end
  end

  `BJ_ASSERT(GateOneRequest, !(reg_req_i.wr && reg_req_i.rd))
  `BJ_ASSERT(GateRspOneAck, rsp_q.ack |=> !rsp_q.ack)
  `BJ_ASSERT_KNOWN(GateDropKnown, drop_o)
  `BJ_ASSERT(GateClosureNeedsDrop, set_invalid || set_octets |-> drop_o)

endmodule
