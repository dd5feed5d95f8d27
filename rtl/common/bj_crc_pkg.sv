// Ethernet CRC-32 as XOR matrices built at elaboration. The state is the
// reflected register, seeded with all ones; a frame that ends with its own
// good FCS leaves bj_pkg::CRC_RESIDUE.

package bj_crc_pkg;

  import bj_pkg::DATA_W;
  import bj_pkg::KEEP_W;

  localparam int CRC_BEAT_W = 32 + DATA_W;
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;

  // State in [31:0], octets from bit 32 on, first octet lowest
  function automatic logic [31:0] crc_serial(input logic [CRC_BEAT_W-1:0] in, input int octets);
    logic [31:0] crc;
    crc = in[31:0];
    for (int i = 0; i < octets; i++) begin
      crc ^= {24'd0, in[32+8*i+:8]};
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? (crc >> 1) ^ CRC_POLY : crc >> 1;
      end
    end
    return crc;
  endfunction

  // Row j holds the input bits that fold into CRC bit j
  function automatic logic [31:0][CRC_BEAT_W-1:0] crc_matrix(input int octets);
    logic [31:0][CRC_BEAT_W-1:0] rows;
    logic [31:0] column;
    rows = '0;
    for (int k = 0; k < 32 + 8 * octets; k++) begin
      column = crc_serial(CRC_BEAT_W'(1) << k, octets);
      for (int j = 0; j < 32; j++) rows[j][k] = column[j];
    end
    return rows;
  endfunction

  localparam logic [31:0][CRC_BEAT_W-1:0] CRC_BEAT_MATRIX = crc_matrix(KEEP_W);

  // A whole beat is one XOR tree per CRC bit, which keeps a CRC loop short
  function automatic logic [31:0] crc_beat(input logic [31:0] crc, input logic [DATA_W-1:0] data);
    logic [31:0] result;
    for (int j = 0; j < 32; j++) result[j] = ^({data, crc} & CRC_BEAT_MATRIX[j]);
    return result;
  endfunction

endpackage
