// Host side of the management port: frame source with sideband and frame sink

module bj_tb_mgmt_bfm
  import bj_pkg::*;
  import bj_tb_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Into the switch
    output logic                             rx_tvalid_o,
    input  logic                             rx_tready_i,
    output logic           [MGMT_DATA_W-1:0] rx_tdata_o,
    output logic           [MGMT_KEEP_W-1:0] rx_tkeep_o,
    output logic                             rx_tlast_o,
    output logic                             rx_tuser_o,
    output bj_host_rx_sb_t                   rx_sb_o,
    // Out of the switch
    input  logic                             tx_tvalid_i,
    output logic                             tx_tready_o,
    input  logic           [MGMT_DATA_W-1:0] tx_tdata_i,
    input  logic           [MGMT_KEEP_W-1:0] tx_tkeep_i,
    input  logic                             tx_tlast_i,
    input  logic                             tx_tuser_i,
    input  bj_host_tx_sb_t                   tx_sb_i
);

  bj_frame        current;
  int             offset;
  int             beat_octets;
  octets_t        assembly;
  bit             in_frame;
  bj_host_tx_sb_t frame_sb;
  longint         pause_until;

  initial begin
    rx_tvalid_o = 1'b0;
    rx_tdata_o = '0;
    rx_tkeep_o = '0;
    rx_tlast_o = 1'b0;
    rx_tuser_o = 1'b0;
    rx_sb_o = '0;
    tx_tready_o = 1'b0;
  end

  always @(posedge clk_i) begin
    // Source
    if (rx_tvalid_o && rx_tready_i && rst_ni) begin
      if (offset == 0) begin
        current.t_first = cycle;
        pause_until = cycle + current.first_gap;
        model.rx_accept(current);
      end
      offset += beat_octets;
      if (offset == current.data.size()) begin
        current = null;
        offset  = 0;
      end
      rx_tvalid_o <= 1'b0;
    end
    if (!rst_ni) begin
      rx_tvalid_o <= 1'b0;
      if (current != null && offset > 0) begin
        bj_frame tail;
        tail = new();
        for (int i = offset; i < current.data.size(); i++) tail.data.push_back(current.data[i]);
        tail.id = current.id;
        tail.tuser = current.tuser;
        tail.sb = current.sb;
        tail.is_tail = 1;
        current = tail;
        offset = 0;
      end
    end else if (!(rx_tvalid_o && !rx_tready_i)) begin
      if (current == null && mgmt_pending.size() != 0 && mgmt_pending[0].not_before <= cycle) begin
        current = mgmt_pending.pop_front();
        current.port = MGMT_PORT;
        offset = 0;
      end
      if (current != null && cycle >= pause_until) begin
        logic [MGMT_DATA_W-1:0] data;
        logic [MGMT_KEEP_W-1:0] keep;
        int n;
        int size;
        size = current.data.size();
        n = (size - offset < MGMT_KEEP_W) ? size - offset : MGMT_KEEP_W;
        data = '0;
        keep = '0;
        for (int i = 0; i < n; i++) begin
          data[8*i+:8] = current.data[offset+i];
          keep[i] = 1'b1;
        end
        beat_octets = n;
        rx_tvalid_o <= 1'b1;
        rx_tdata_o <= data;
        rx_tkeep_o <= keep;
        rx_tlast_o <= (offset + n == size);
        rx_tuser_o <= (offset + n == size) && current.tuser;
        rx_sb_o <= current.sb;
      end
    end

    mgmt_busy = current != null;

    // Sink
    if (!rst_ni) in_frame = 0;
    if (rst_ni && tx_tvalid_i && tx_tready_o) begin
      int n;
      n = 0;
      while (n < MGMT_KEEP_W && tx_tkeep_i[n]) n++;
      for (int i = n; i < MGMT_KEEP_W; i++) check(!tx_tkeep_i[i], "host tkeep not contiguous");
      if (!tx_tlast_i) check(n == MGMT_KEEP_W, "host partial beat before tlast");
      if (!in_frame) begin
        assembly.delete();
        frame_sb = tx_sb_i;
        in_frame = 1;
      end else begin
        check(tx_sb_i == frame_sb, "host sideband changed within a frame");
      end
      for (int i = 0; i < n; i++) assembly.push_back(tx_tdata_i[8*i+:8]);
      if (tx_tlast_i) begin
        in_frame = 0;
        sb.on_frame(MGMT_PORT, 0, assembly, tx_tuser_i, 1, frame_sb);
      end
    end
    tx_tready_o <= rst_ni && !tx_stall[MGMT_PORT][0] &&
        (tx_backpressure_pct[MGMT_PORT] == 0 || rnd() % 100 >= tx_backpressure_pct[MGMT_PORT]);
  end

endmodule
