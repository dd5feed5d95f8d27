// Stream identification: 256 key and care entries in flops, compared with
// every header's tuple at once, lowest index winning. The care bits are
// built from the mode and masks when an entry is written, so the compare is
// only an XOR and a mask per bit. Table reads come from a copy of the whole
// entry in a RAM, which also holds the masks and mode as written.

`include "bj_assert.svh"

module bj_psfp_sid
  import bj_pkg::*;
  import bj_psfp_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Clearing of the read copy after reset
    input  logic                             init_i,
    input  logic          [   SID_IDX_W-1:0] init_addr_i,
    // Lookup, result four cycles later
    input  logic                             look_valid_i,
    input  bj_sid_key_t                      look_key_i,
    output logic                             hit_valid_o,
    output logic                             hit_o,
    output logic          [SID_HANDLE_W-1:0] handle_o,
    // Table access, read data one cycle after the read
    input  logic                             write_i,
    input  logic                             read_i,
    input  logic          [   SID_IDX_W-1:0] index_i,
    input  bj_sid_entry_t                    wdata_i,
    output bj_sid_entry_t                    rdata_o
);

  // Care bits of a written entry. DA plus VID mode is a fixed mask.
  bj_sid_care_t write_care;
  bj_sid_key_t write_key;

  always_comb begin
    write_care.is_tagged = wdata_i.tagged_care;
    if (wdata_i.mode) begin
      write_care.etype = 1'b0;
      write_care.pcp   = '0;
      write_care.vid   = '1;
      write_care.sa    = '0;
      write_care.da    = '1;
    end else begin
      write_care.etype = wdata_i.etype_care;
      write_care.pcp   = wdata_i.pcp_mask;
      write_care.vid   = wdata_i.vid_mask;
      write_care.sa    = wdata_i.sa_mask;
      write_care.da    = wdata_i.da_mask;
    end
    write_key = wdata_i.key;
  end

  // Entries. The handle is written one cycle after the key, because it is
  // read one stage after the compare, so a lookup sees the whole old entry
  // or the whole new one.
  logic [NUM_STREAM_IDS-1:0] valid_q;
  bj_sid_care_t [NUM_STREAM_IDS-1:0] care_q;
  bj_sid_key_t [NUM_STREAM_IDS-1:0] key_q;
  logic [NUM_STREAM_IDS-1:0][SID_HANDLE_W-1:0] handle_q;
  logic handle_write_q;
  logic [SID_IDX_W-1:0] handle_index_q;
  logic [SID_HANDLE_W-1:0] handle_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      handle_write_q <= 1'b0;
    end else begin
      if (write_i) valid_q[index_i] <= wdata_i.valid;
      handle_write_q <= write_i;
    end
  end

  // Key, care and handle need no reset, because a clear valid bit hides them
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      care_q[index_i] <= write_care;
      key_q[index_i]  <= write_key;
      handle_index_q  <= index_i;
      handle_data_q   <= wdata_i.handle;
    end
    if (handle_write_q) handle_q[handle_index_q] <= handle_data_q;
  end

  // Read copy
  bj_sid_entry_t copy_wdata;

  always_comb begin
    copy_wdata = init_i ? '0 : wdata_i;
    copy_wdata.reserved = '0;
  end

  bj_ram_sp #(
      .DEPTH(NUM_STREAM_IDS),
      .WIDTH($bits(bj_sid_entry_t))
  ) u_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (init_i || write_i || read_i),
      .we_i   (init_i || write_i),
      .addr_i (init_i ? init_addr_i : index_i),
      .wdata_i(copy_wdata),
      .rdata_o(rdata_o)
  );

  // Lookup key
  logic key_valid_q;
  bj_sid_key_t look_key_q;

  always_ff @(posedge clk_i) begin
    look_key_q <= look_key_i;
  end

  // Compare
  logic [NUM_STREAM_IDS-1:0] match;
  logic [NUM_STREAM_IDS-1:0] match_q;
  logic match_valid_q;

  always_comb begin
    for (int i = 0; i < NUM_STREAM_IDS; i++) begin
      bj_sid_key_t diff;
      diff = look_key_q ^ key_q[i];
      match[i] = valid_q[i] &&
          !(care_q[i].is_tagged && diff.is_tagged) &&
          !(care_q[i].etype && |diff.etype) &&
          ((diff.pcp & care_q[i].pcp) == '0) &&
          ((diff.vid & care_q[i].vid) == '0) &&
          ((diff.sa & care_q[i].sa) == '0) &&
          ((diff.da & care_q[i].da) == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    match_q <= match;
  end

  // First hit of each group
  logic [SID_GROUPS-1:0] group_hit;
  logic [SID_GROUPS-1:0][SID_HANDLE_W-1:0] group_handle;
  logic [SID_GROUPS-1:0] group_hit_q;
  logic [SID_GROUPS-1:0][SID_HANDLE_W-1:0] group_handle_q;
  logic group_valid_q;

  always_comb begin
    for (int g = 0; g < SID_GROUPS; g++) begin
      group_hit[g] = 1'b0;
      group_handle[g] = '0;
      for (int k = SID_GROUP - 1; k >= 0; k--) begin
        if (match_q[g*SID_GROUP+k]) begin
          group_hit[g] = 1'b1;
          group_handle[g] = handle_q[g*SID_GROUP+k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    group_hit_q <= group_hit;
    group_handle_q <= group_handle;
  end

  // First group
  logic hit;
  logic [SID_HANDLE_W-1:0] handle;
  logic out_valid_q;
  logic out_hit_q;
  logic [SID_HANDLE_W-1:0] out_handle_q;

  always_comb begin
    hit = 1'b0;
    handle = '0;
    for (int g = SID_GROUPS - 1; g >= 0; g--) begin
      if (group_hit_q[g]) begin
        hit = 1'b1;
        handle = group_handle_q[g];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    out_hit_q <= hit;
    out_handle_q <= handle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q   <= 1'b0;
      match_valid_q <= 1'b0;
      group_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      key_valid_q   <= look_valid_i;
      match_valid_q <= key_valid_q;
      group_valid_q <= match_valid_q;
      out_valid_q   <= group_valid_q;
    end
  end

  assign hit_valid_o = out_valid_q;
  assign hit_o = out_valid_q && out_hit_q;
  assign handle_o = out_handle_q;

  `BJ_ASSERT(SidOneAccess, !(write_i && read_i))
  `BJ_ASSERT(SidNoAccessInInit, init_i |-> !write_i && !read_i)
  `BJ_ASSERT_KNOWN(SidHitKnown, hit_o)
  `BJ_ASSERT(SidHandleKnown, hit_o |-> !$isunknown(handle_o))

endmodule
