// Register window of one gate list

`include "bj_assert.svh"

// The list keeps the fields that it needs every cycle. The cycle times, base
// times, hold advance and change times sit in the shared parameter RAMs
// (bj_gate_params), which answer those offsets.
module bj_gate_regs
  import bj_pkg::*;
  import bj_gate_pkg::*;
#(
    parameter bit PORT = 1'b1,
    parameter int ENTRIES = PORT ? GCL_ENTRIES : SGCL_ENTRIES,
    localparam int IdxW = $clog2(ENTRIES),
    localparam int LenW = IdxW + 1,
    localparam int StateW = PORT ? NUM_CLASSES : 2 + CLASS_W
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  bj_list_reg_req_t                        reg_req_i,
    output logic             [    31:0]             reg_rdata_o,
    output logic                                    reg_err_o,
    // Admin parameters and requests
    input  logic                                    locked_i,
    input  logic                                    init_done_i,
    output logic                                    enable_o,
    output logic             [StateW-1:0]           admin_states_o,
    output logic             [  LenW-1:0]           admin_len_o,
    input  logic                                    cycle_we_i,
    input  logic                                    cycle_zero_i,
    output logic                                    request_o,
    output logic                                    request_bad_o,
    output logic                                    err_clear_o,
    // Read-back
    input  logic             [GATE_STATUS_W-1:0]    status_i,
    input  logic             [StateW-1:0]           oper_states_i,
    input  logic             [  LenW-1:0]           oper_len_i,
    input  logic             [  IdxW-1:0]           oper_entry_i
);

  // Word offsets
  localparam int RegCtrl = 0;
  localparam int RegAdminStates = 1;
  localparam int RegAdminLength = 2;
  localparam int RegAdminCycle = 3;
  localparam int RegAdminExt = 4;
  localparam int RegAdminBaseNs = 5;
  localparam int RegAdminBaseSecLo = 6;
  localparam int RegAdminBaseSecHi = 7;
  localparam int RegStatus = 8;
  localparam int RegOperStates = 9;
  localparam int RegOperLength = 10;
  localparam int RegChangeSecHi = 14;
  localparam int RegHoldAdvance = 15;
  localparam int RegOperEntry = 20;

  // ADMIN_LIST_LENGTH keeps the field of the full-size lists in every build,
  // so a reduced list refuses a length it can't hold instead of wrapping it
  localparam int PortLenRegW = 9;
  localparam int StreamLenRegW = 6;
  localparam int LenRegW = PORT ? PortLenRegW : StreamLenRegW;

  logic enable_q;
  logic [StateW-1:0] admin_states_q;
  logic [LenRegW-1:0] admin_len_q;
  logic cycle_zero_q;
  logic [31:0] reg_rdata_q;
  logic reg_err_q;

  function automatic logic [31:0] merge(input logic [31:0] old, input bj_list_reg_req_t req);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = req.strb[b] ? req.wdata[8*b+:8] : old[8*b+:8];
    return value;
  endfunction

  // Write checks
  logic reg_wr;
  logic [31:0] ctrl_new;
  logic ctrl_request;
  logic ctrl_refused;
  logic wr_known;

  assign reg_wr = reg_req_i.wr;
  assign ctrl_new = merge({30'd0, 1'b0, enable_q}, reg_req_i);
  assign ctrl_request = reg_wr && reg_req_i.offset == REG_OFFSET_W'(RegCtrl) && ctrl_new[1] &&
      ctrl_new[0];
  assign ctrl_refused = ctrl_request && (locked_i || !init_done_i);

  always_comb begin
    wr_known = 1'b1;
    unique case (32'(reg_req_i.offset))
      RegCtrl: wr_known = !ctrl_refused;
      RegAdminStates, RegAdminLength, RegAdminCycle, RegAdminExt, RegAdminBaseNs,
          RegAdminBaseSecLo, RegAdminBaseSecHi, RegStatus:
      wr_known = 1'b1;
      RegHoldAdvance: wr_known = PORT;
      default: wr_known = 1'b0;
    endcase
  end

  // Admin registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q       <= 1'b0;
      admin_states_q <= StateW'(admin_states_reset(PORT));
      admin_len_q    <= '0;
    end else if (reg_wr && wr_known) begin
      unique case (32'(reg_req_i.offset))
        RegCtrl: enable_q <= ctrl_new[0];
        RegAdminStates: admin_states_q <= StateW'(merge(32'(admin_states_q), reg_req_i));
        RegAdminLength: admin_len_q <= LenRegW'(merge(32'(admin_len_q), reg_req_i));
        default: ;
      endcase
    end
  end

  // The cycle time is merged in the parameter RAM a cycle after its write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle_zero_q <= 1'b1;
    else if (cycle_we_i) cycle_zero_q <= cycle_zero_i;
  end

  assign enable_o       = enable_q;
  assign admin_states_o = admin_states_q;
  assign admin_len_o    = LenW'(admin_len_q);
  assign request_o      = ctrl_request && !ctrl_refused;
  assign request_bad_o  = admin_len_q == '0 || 32'(admin_len_q) > ENTRIES || cycle_zero_q;
  assign err_clear_o    = reg_wr && 32'(reg_req_i.offset) == RegStatus && reg_req_i.strb[0] &&
      reg_req_i.wdata[2];

  // Reads
  logic [31:0] rd_word;

  always_comb begin
    rd_word = '0;
    unique case (32'(reg_req_i.offset))
      RegCtrl: rd_word = {31'd0, enable_q};
      RegAdminStates: rd_word = 32'(admin_states_q);
      RegAdminLength: rd_word = 32'(admin_len_q);
      RegStatus: rd_word = 32'(status_i);
      RegOperStates: rd_word = 32'(oper_states_i);
      RegOperLength: rd_word = 32'(oper_len_i);
      RegOperEntry: rd_word = 32'(oper_entry_i);
      default: rd_word = '0;
    endcase
  end

  // Response, one cycle after the access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rdata_q <= '0;
      reg_err_q   <= 1'b0;
    end else begin
      reg_rdata_q <= '0;
      reg_err_q   <= 1'b0;
      if (reg_req_i.rd) begin
        reg_err_q   <= !PORT && reg_req_i.offset > REG_OFFSET_W'(RegChangeSecHi) ||
            reg_req_i.offset > REG_OFFSET_W'(RegOperEntry);
        reg_rdata_q <= rd_word;
      end else if (reg_wr) begin
        reg_err_q <= !wr_known;
      end
    end
  end

  assign reg_rdata_o = reg_rdata_q;
  assign reg_err_o   = reg_err_q;

  `BJ_ASSERT(response_after_access, reg_err_q || reg_rdata_q != '0 |-> $past(reg_wr || reg_req_i.rd))
  `BJ_ASSERT_KNOWN(enable_known, enable_q)

endmodule
