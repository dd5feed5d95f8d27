// Ethernet CRC-32 over one beat with byte enables. Octet 0 of the beat is
// the first on the wire and keep must be contiguous from bit 0. The state is
// the reflected register, seeded with all ones; a frame that ends with its
// own good FCS leaves bj_pkg::CRC_RESIDUE.

module bj_crc32 #(
    parameter int OCTETS = 16
) (
    input  logic [31:0]         crc_i,
    input  logic [OCTETS*8-1:0] data_i,
    input  logic [OCTETS-1:0]   keep_i,
    output logic [31:0]         crc_o
);

  localparam logic [31:0] Poly = 32'hEDB8_8320;

  function automatic logic [31:0] crc_octet(input logic [31:0] crc, input logic [7:0] octet);
    logic [31:0] c;
    c = crc ^ {24'd0, octet};
    for (int b = 0; b < 8; b++) begin
      c = c[0] ? (c >> 1) ^ Poly : c >> 1;
    end
    return c;
  endfunction

  always_comb begin
    crc_o = crc_i;
    for (int i = 0; i < OCTETS; i++) begin
      if (keep_i[i]) crc_o = crc_octet(crc_o, data_i[i*8+:8]);
    end
  end

endmodule
