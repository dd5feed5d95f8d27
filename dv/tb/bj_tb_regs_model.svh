// Registers of statistics, interrupts, timestamps, learning and stream filtering

function void irq_event(int bits);
  regs[REG_IRQ_STATUS] |= bits & IRQ_MASK;
endfunction

// Registers added to the map; returns 1 when the address is one of them
function bit area_reg_info(int addr, output logic [31:0] mask, output logic [31:0] rst,
                           output reg_kind_e kind);
  mask = '1;
  rst  = 0;
  kind = REG_UNMAPPED;
  if (addr >= STATS_RX_BASE) begin
    bit known;
    int group;
    int row;
    int index;
    bit high;
    if (stats_decode(addr, known, group, row, index, high)) kind = REG_RO_CONST;
    return 1;
  end
  if (addr >= REG_PSFP_GATE_BASE && addr < REG_PSFP_GATE_BASE + 16'h1000) begin
    if (addr >= REG_PSFP_GATE_BASE + 16 * NUM_SGATES) return 1;
    case (addr % 16)
      PSFP_GATE_CTRL: begin
        mask = 3;
        kind = REG_RW;
      end
      PSFP_GATE_OCTET_MAX: begin
        mask = GATE_OCTETS_MAX;
        kind = REG_RW;
      end
      PSFP_GATE_STATUS: begin
        mask = 3;
        kind = REG_W1C;
      end
      default: kind = REG_RO_CONST;
    endcase
    return 1;
  end
  if (addr >= REG_SGATE_BASE && addr < REG_SGATE_BASE + SGATE_STRIDE * NUM_SGATES &&
      addr % SGATE_STRIDE == SGATE_ADMIN_STATE) begin
    mask = 32'h1F;
    rst  = 1;
    kind = REG_RW;
    return 1;
  end
  if (addr >= REG_TS_BASE && addr < REG_TS_BASE + TS_STRIDE * NUM_NET_PORTS) begin
    case (addr % TS_STRIDE)
      0: begin
        mask = 32'h100;
        kind = REG_W1C;
      end
      4, 8, 12, 16: kind = REG_RO_DYN;
      default: kind = REG_UNMAPPED;
    endcase
    return 1;
  end
  if (addr >= REG_TBL_WDATA && addr < REG_TBL_WDATA + 4 * TBL_WORDS) begin
    kind = REG_RW;
    return 1;
  end
  if (addr >= REG_TBL_RDATA && addr < REG_TBL_RDATA + 4 * TBL_WORDS) begin
    kind = REG_RO_DYN;
    return 1;
  end
  if (addr >= REG_PORT_BASE && addr < REG_PORT_BASE + PORT_STRIDE * NUM_PORTS) begin
    int p;
    int off;
    p   = (addr - REG_PORT_BASE) / PORT_STRIDE;
    off = (addr - REG_PORT_BASE) % PORT_STRIDE;
    if (off == PREG_CTRL) begin
      mask = 32'h73F;
      rst  = (p < NUM_FAST_PORTS) ? 32'h6 : 32'h4;
      kind = REG_RW;
      return 1;
    end
    if (off == PREG_CBS_ENABLE) begin
      mask = 32'hFF;
      kind = REG_RW;
      return 1;
    end
    if (off >= PREG_IDLE_SLOPE && off < PREG_IDLE_SLOPE + 4 * NUM_CLASSES) begin
      kind = REG_RW;
      return 1;
    end
    return 0;
  end
  case (addr)
    REG_IRQ_STATUS: begin
      mask = IRQ_MASK;
      kind = REG_W1C;
    end
    REG_IRQ_ENABLE: begin
      mask = IRQ_MASK;
      kind = REG_RW;
    end
    REG_AGE_PERIOD: kind = REG_RW;
    REG_CT_LATE_COUNT: kind = REG_RO_DYN;
    REG_STATS_CLEAR: begin
      mask = 32'h3F;
      kind = REG_WO;
    end
    REG_TBL_CMD: begin
      mask = 32'h3F;
      kind = REG_RW;
    end
    default: return 0;
  endcase
  return 1;
endfunction

// Statistics block address to counter; returns 0 where no counter sits
function bit stats_decode(int addr, output bit known, output int group, output int row,
                          output int index, output bit high);
  int base;
  int stride;
  int rows;
  int count;
  known = 1;
  high  = addr[2];
  if (addr >= STATS_FILTER_BASE) begin
    group = STATS_GROUP_FILTER;
    base = STATS_FILTER_BASE;
    stride = STATS_FILTER_STRIDE;
    rows = NUM_FILTERS;
    count = NUM_FILTER_STATS;
  end else if (addr >= STATS_SGATE_BASE) begin
    group = STATS_GROUP_SGATE;
    base = STATS_SGATE_BASE;
    stride = STATS_SGATE_STRIDE;
    rows = NUM_SGATES;
    count = NUM_SGATE_STATS;
  end else if (addr >= STATS_SWITCH_BASE) begin
    group = STATS_GROUP_SWITCH;
    base = STATS_SWITCH_BASE;
    stride = 16'h800;
    rows = 1;
    count = NUM_SWITCH_STATS;
  end else begin
    group = (addr - STATS_RX_BASE) / 16'h1000;
    base = STATS_RX_BASE + 16'h1000 * group;
    stride = STATS_ROW_STRIDE;
    rows = NUM_PORTS;
    count = (group == STATS_GROUP_RX) ? NUM_RX_STATS :
        (group == STATS_GROUP_TX) ? NUM_TX_STATS : NUM_CLASS_STATS;
  end
  row   = (addr - base) / stride;
  index = ((addr - base) % stride) / 8;
  return row < rows && index < count;
endfunction

function longint unsigned stats_counter(int group, int row, int index, output bit known);
  known = 1;
  case (group)
    STATS_GROUP_RX: begin
      return stats.rx[row][index];
    end
    STATS_GROUP_TX: begin
      if (row == MGMT_PORT && index < TXS_OCTETS) known = 0;
      return stats.tx[row][index];
    end
    STATS_GROUP_CLASS: begin
      if (index >= CLS_TAIL_DROP) known = 0;
      return stats.cls[row][index];
    end
    STATS_GROUP_SWITCH: begin
      if ((index == DROP_NONE || index == DROP_METER) && loose_commits != 0) known = 0;
      if (index < NUM_DROP_CAUSES) return commit[index];
      if (fdb_age_sweep() != 0 && index == SWS_FDB + FDB_EVT_AGED) known = 0;
      return fdb_events[index-SWS_FDB];
    end
    STATS_GROUP_FILTER: begin
      if (filter_loose[row] && (index == FLT_PASSING || index == FLT_RED)) known = 0;
      return stats.filter[row][index];
    end
    default: return stats.sgate[row][index];
  endcase
endfunction

function logic [31:0] stats_value(int addr, output bit known);
  int group;
  int row;
  int index;
  bit high;
  longint unsigned value;
  if (!stats_decode(addr, known, group, row, index, high)) return 0;
  value = stats_counter(group, row, index, known);
  return high ? value[63:32] : value[31:0];
endfunction

function bit area_ro_value(int addr, output logic [31:0] data, output bit known);
  known = 1;
  data  = 0;
  if (addr >= STATS_RX_BASE) begin
    data = stats_value(addr, known);
    return 1;
  end
  if (addr >= REG_PSFP_GATE_BASE && addr < REG_PSFP_GATE_BASE + 16 * NUM_SGATES) begin
    data = gate_octets[(addr-REG_PSFP_GATE_BASE)/16];
    return 1;
  end
  return 0;
endfunction

function void stats_clear(logic [5:0] groups);
  stats.clear(groups);
  if (groups[STATS_GROUP_RX]) begin
    foreach (rx_frames[p, s]) rx_frames[p][s] = 0;
    foreach (rx_drop[p, i]) rx_drop[p][i] = 0;
    foreach (rx_err[p, i]) rx_err[p][i] = 0;
  end
  if (groups[STATS_GROUP_TX]) foreach (sb.tx_frames[p, s]) sb.tx_frames[p][s] = 0;
  if (groups[STATS_GROUP_SWITCH]) begin
    void'(fdb_age_sweep());
    foreach (commit[i]) commit[i] = 0;
    foreach (fdb_events[i]) fdb_events[i] = 0;
  end
endfunction

// Table commands of the stream filtering tables and the refused ones; returns 1 when handled
function bit area_table_command(logic [31:0] cmd, int index);
  logic [255:0] wdata;
  for (int k = 0; k < TBL_WORDS; k++)
    wdata[32*k+:32] = regs.exists(REG_TBL_WDATA + 4 * k) ? regs[REG_TBL_WDATA+4*k] : 0;
  tbl_err = 0;
  if (cmd[3:0] >= NUM_TBL_TARGETS || (cmd[5:4] == TBL_OP_FLUSH && cmd[3:0] != TBL_FDB)) begin
    tbl_err   = 1;
    tbl_rdata = '0;
    return 1;
  end
  if (cmd[3:0] < TBL_STREAM_ID) return 0;
  if (index >= NUM_STREAM_IDS || cmd[5:4] > TBL_OP_WRITE) begin
    tbl_err   = 1;
    tbl_rdata = '0;
    return 1;
  end
  if (cmd[5:4] == TBL_OP_WRITE) begin
    case (cmd[3:0])
      TBL_STREAM_ID: begin
        wdata[254:250] = '0;
        sid_tbl[index] = wdata;
      end
      TBL_FILTER: filter_tbl[index] = {220'b0, wdata[35:31], 1'b0, wdata[29:0]};
      default: meter_written(index, wdata);
    endcase
    tbl_rdata = '0;
    return 1;
  end
  case (cmd[3:0])
    TBL_STREAM_ID: tbl_rdata = sid_tbl[index];
    TBL_FILTER: tbl_rdata = filter_tbl[index];
    default: begin
      tbl_rdata = meter_tbl[index];
      tbl_rdata[100] = meter_red[index];
    end
  endcase
  return 1;
endfunction
