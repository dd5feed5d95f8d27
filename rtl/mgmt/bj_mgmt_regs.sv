// Configuration, interrupt and time registers

`include "bj_assert.svh"

// Every register is read through its 32-bit view, and a write merges the byte
// strobes into that view before the fields are stored, so bits outside the
// fields read as zero. The time control pulses leave in the cycle after the
// TIME_CTRL write, and the capture samples time_i one cycle later, which is
// the cycle in which the counter applies a set or step from the same write.
module bj_mgmt_regs
  import bj_pkg::*;
  import bj_mgmt_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           init_done_i,
    // Register port
    input  logic                           wr_en_i,
    input  logic         [AXIL_ADDR_W-1:2] wr_word_i,
    input  logic         [           31:0] wr_data_i,
    input  logic         [            3:0] wr_strb_i,
    output logic                           wr_hit_o,
    output logic                           wr_err_o,
    input  logic         [AXIL_ADDR_W-1:2] rd_word_i,
    output logic                           rd_hit_o,
    output logic         [           31:0] rd_data_o,
    // Interrupt sources and line
    input  logic         [    NUM_IRQ-1:0] irq_set_i,
    output logic                           irq_o,
    // Configuration and time
    output bj_cfg_t                        cfg_o,
    output bj_time_ctl_t                   time_ctl_o,
    input  bj_time_t                       time_i,
    // Cut-through claims refused because the decision came late
    input  logic                           ct_late_i
);

  typedef logic [AXIL_ADDR_W-1:2] word_t;
  typedef logic [AXIL_ADDR_W-1:0] addr_t;

  // Constants and reset values
  localparam logic [31:0] IdValue = 32'h424A_5453;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [CELL_CNT_W-1:0] ReserveReset = CELL_CNT_W'(NUM_CELLS / 128);
  // One 1,518-octet frame (24 cells) per context at full size, 432 cells of
  // 16,384, scaled with the buffer in the reduced build (54 of 2,048)
  localparam logic [CELL_CNT_W-1:0] HeadroomReset = CELL_CNT_W'(NUM_CELLS * 27 / 1024);
  localparam logic [CELL_CNT_W-1:0] CellThresholdReset = CELL_CNT_W'(NUM_CELLS);
  localparam logic [DESC_CNT_W-1:0] FrameThresholdReset = DESC_CNT_W'(NUM_DESC);
  // 512 of 16,384 descriptors, 64 of 2,048 in the reduced build
  localparam logic [DESC_CNT_W-1:0] DescReserveReset = DESC_CNT_W'(NUM_DESC / 32);
  localparam logic [23:0] TimeIncrReset = 24'h03_2000;
  localparam logic [NUM_CLASSES-1:0][CLASS_W-1:0] PrioMapReset = 24'hFA_C688;
  localparam logic [VID_W-1:0] PvidReset = VID_W'(1);
  localparam int NumTimeWords = 4;
  localparam int PortBlockW = 8;
  localparam int IndexW = 4;

  // Field positions
  localparam int CtrlEnable = 0;
  localparam int CtrlSpeedLsb = 1;
  localparam int CtrlFilter = 3;
  localparam int CtrlAcceptLsb = 4;
  localparam int CtrlSwHold = 8;
  localparam int CtrlCutThrough = 9;
  localparam int CtrlLearn = 10;
  localparam int VlanPcpLsb = 12;
  localparam int IncrNsLsb = 16;
  localparam int StepNegBit = 31;
  localparam int TimeCtrlCapture = 0;
  localparam int TimeCtrlSet = 1;
  localparam int TimeCtrlStep = 2;

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegVersion,
    RegStatus,
    RegIrqStatus,
    RegIrqEnable,
    RegReserveExp,
    RegReservePre,
    RegAdmHeadroom,
    RegDescReserve,
    RegClassThreshold,
    RegQueueCellThreshold,
    RegQueueFrameThreshold,
    RegAgePeriod,
    RegCtLateCount,
    RegTimeCtrl,
    RegTimeIncr,
    RegTimeCap,
    RegTimeSet,
    RegTimeStep,
    RegPortCtrl,
    RegPortPreempt,
    RegPortPrioMap,
    RegPortVlan,
    RegPortAdmThreshold,
    RegPortCbsEnable,
    RegPortIdleSlope
  } reg_e;

  typedef struct packed {
    reg_e              kind;
    logic [IndexW-1:0] index;
    bj_class_t         tclass;
  } reg_sel_t;

  function automatic reg_sel_t decode(input word_t word);
    addr_t addr;
    reg_sel_t sel;
    addr = {word, 2'b00};
    sel  = '{kind: RegNone, index: '0, tclass: addr[4:2]};
    if (addr[15:12] == 4'h0) begin
      unique case (addr[11:0]) inside
        12'h000: sel.kind = RegId;
        12'h004: sel.kind = RegVersion;
        12'h008: sel.kind = RegStatus;
        12'h00C: sel.kind = RegIrqStatus;
        12'h010: sel.kind = RegIrqEnable;
        12'h018: sel.kind = RegDescReserve;
        12'h020: sel.kind = RegReserveExp;
        12'h024: sel.kind = RegReservePre;
        12'h030: sel.kind = RegAgePeriod;
        12'h038: sel.kind = RegAdmHeadroom;
        12'h03C: sel.kind = RegCtLateCount;
        [12'h040 : 12'h05C]: sel.kind = RegClassThreshold;
        [12'h060 : 12'h07C]: sel.kind = RegQueueCellThreshold;
        [12'h080 : 12'h09C]: sel.kind = RegQueueFrameThreshold;
        12'h200: sel.kind = RegTimeCtrl;
        12'h204: sel.kind = RegTimeIncr;
        [12'h208 : 12'h214]: sel.kind = RegTimeCap;
        [12'h218 : 12'h224]: sel.kind = RegTimeSet;
        [12'h228 : 12'h230]: sel.kind = RegTimeStep;
        default: ;
      endcase
      unique case (sel.kind)
        RegClassThreshold, RegQueueCellThreshold, RegQueueFrameThreshold:
        sel.index = IndexW'(addr[4:2]);
        RegTimeCap: sel.index = IndexW'((addr[7:0] - 8'h08) >> 2);
        RegTimeSet: sel.index = IndexW'((addr[7:0] - 8'h18) >> 2);
        RegTimeStep: sel.index = IndexW'((addr[7:0] - 8'h28) >> 2);
        default: ;
      endcase
    end else if (addr[15:12] == 4'h1 && addr[11:8] < 4'(NUM_PORTS)) begin
      sel.index = addr[11:8];
      unique case (addr[PortBlockW-1:0]) inside
        8'h00: sel.kind = RegPortCtrl;
        8'h04: sel.kind = RegPortPreempt;
        8'h08: sel.kind = RegPortPrioMap;
        8'h0C: sel.kind = RegPortVlan;
        8'h10: sel.kind = RegPortAdmThreshold;
        8'h14: sel.kind = RegPortCbsEnable;
        [8'hC0 : 8'hDC]: sel.kind = RegPortIdleSlope;
        default: ;
      endcase
    end
    return sel;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return result;
  endfunction

  // Register state
  logic [NUM_IRQ-1:0] irq_status_q;
  logic [NUM_IRQ-1:0] irq_enable_q;
  logic [31:0] age_period_q;
  logic [31:0] ct_late_count_q;
  logic [CELL_CNT_W-1:0] reserve_exp_q;
  logic [CELL_CNT_W-1:0] reserve_pre_q;
  logic [CELL_CNT_W-1:0] adm_headroom_q;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] class_threshold_q;
  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] queue_cell_threshold_q;
  logic [NUM_CLASSES-1:0][DESC_CNT_W-1:0] queue_frame_threshold_q;
  logic [DESC_CNT_W-1:0] desc_reserve_q;
  logic [23:0] time_incr_q;
  bj_time_t time_cap_q;
  bj_time_t time_set_q;
  logic [SEC_W-1:0] step_sec_q;
  logic [NS_W-1:0] step_ns_q;
  logic step_neg_q;
  logic capture_q;
  logic capture_now_q;
  logic set_q;
  logic step_q;
  logic [NUM_PORTS-1:0] enable_q;
  bj_speed_e [NUM_PORTS-1:0] speed_q;
  logic [NUM_PORTS-1:0] ingress_filter_q;
  logic [NUM_PORTS-1:0][1:0] accept_q;
  logic [NUM_PORTS-1:0] sw_hold_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] preempt_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][CLASS_W-1:0] prio_map_q;
  logic [NUM_PORTS-1:0][VID_W-1:0] pvid_q;
  logic [NUM_PORTS-1:0][PCP_W-1:0] default_pcp_q;
  logic [NUM_PORTS-1:0][CELL_CNT_W-1:0] adm_threshold_q;
  logic [NUM_PORTS-1:0] ct_enable_q;
  logic [NUM_PORTS-1:0] learn_enable_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] cbs_enable_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][31:0] idle_slope_q;

  // Views of time registers as 32-bit words
  logic [NumTimeWords-1:0][31:0] cap_words;
  logic [NumTimeWords-1:0][31:0] set_words;
  logic [NumTimeWords-2:0][31:0] step_words;

  always_comb begin
    cap_words[0] = 32'(time_cap_q.frac);
    cap_words[1] = time_cap_q.ns;
    cap_words[2] = time_cap_q.sec[31:0];
    cap_words[3] = 32'(time_cap_q.sec[SEC_W-1:32]);
    set_words[0] = 32'(time_set_q.frac);
    set_words[1] = time_set_q.ns;
    set_words[2] = time_set_q.sec[31:0];
    set_words[3] = 32'(time_set_q.sec[SEC_W-1:32]);
    step_words[0] = step_ns_q;
    step_words[1] = step_sec_q[31:0];
    step_words[2] = 32'(step_sec_q[SEC_W-1:32]);
    step_words[2][StepNegBit] = step_neg_q;
  end

  function automatic logic [31:0] view(input reg_sel_t sel);
    logic [31:0] value;
    value = '0;
    unique case (sel.kind)
      RegId: value = IdValue;
      RegVersion: value = VersionValue;
      RegStatus: value = 32'(init_done_i);
      RegIrqStatus: value = 32'(irq_status_q);
      RegIrqEnable: value = 32'(irq_enable_q);
      RegReserveExp: value = 32'(reserve_exp_q);
      RegReservePre: value = 32'(reserve_pre_q);
      RegAdmHeadroom: value = 32'(adm_headroom_q);
      RegDescReserve: value = 32'(desc_reserve_q);
      RegClassThreshold: value = 32'(class_threshold_q[sel.index[CLASS_W-1:0]]);
      RegQueueCellThreshold: value = 32'(queue_cell_threshold_q[sel.index[CLASS_W-1:0]]);
      RegQueueFrameThreshold: value = 32'(queue_frame_threshold_q[sel.index[CLASS_W-1:0]]);
      RegAgePeriod: value = age_period_q;
      RegCtLateCount: value = ct_late_count_q;
      RegTimeIncr: value = 32'(time_incr_q);
      RegTimeCap: value = cap_words[sel.index[1:0]];
      RegTimeSet: value = set_words[sel.index[1:0]];
      RegTimeStep: value = step_words[sel.index[1:0]];
      RegPortCtrl: begin
        value[CtrlEnable] = enable_q[sel.index];
        value[CtrlSpeedLsb+:2] = speed_q[sel.index];
        value[CtrlFilter] = ingress_filter_q[sel.index];
        value[CtrlAcceptLsb+:2] = accept_q[sel.index];
        value[CtrlSwHold] = sw_hold_q[sel.index];
        value[CtrlCutThrough] = ct_enable_q[sel.index];
        value[CtrlLearn] = learn_enable_q[sel.index];
      end
      RegPortPreempt: value = 32'(preempt_q[sel.index]);
      RegPortPrioMap: value = 32'(prio_map_q[sel.index]);
      RegPortVlan: begin
        value[VID_W-1:0] = pvid_q[sel.index];
        value[VlanPcpLsb+:PCP_W] = default_pcp_q[sel.index];
      end
      RegPortAdmThreshold: value = 32'(adm_threshold_q[sel.index]);
      RegPortCbsEnable: value = 32'(cbs_enable_q[sel.index]);
      RegPortIdleSlope: value = idle_slope_q[sel.index][sel.tclass];
      default: ;
    endcase
    return value;
  endfunction

  // Read port
  reg_sel_t rd_sel;

  always_comb begin
    rd_sel = decode(rd_word_i);
    rd_hit_o = rd_sel.kind != RegNone;
    rd_data_o = view(rd_sel);
  end

  // Write port
  reg_sel_t wr_sel;
  logic [31:0] wr_value;
  logic [31:0] wr_strobed;
  logic wr_ok;
  logic [NUM_IRQ-1:0] irq_clear;

  always_comb begin
    wr_sel = decode(wr_word_i);
    wr_value = merge(view(wr_sel), wr_data_i, wr_strb_i);
    wr_strobed = merge('0, wr_data_i, wr_strb_i);
    wr_hit_o = wr_sel.kind != RegNone;
    unique case (wr_sel.kind)
      RegId, RegVersion, RegStatus, RegTimeCap, RegCtLateCount: wr_err_o = 1'b1;
      RegPortCtrl:
      wr_err_o = int'(wr_sel.index) >= NUM_FAST_PORTS && wr_value[CtrlSpeedLsb+:2] == SPEED_25G;
      RegTimeSet: wr_err_o = wr_sel.index == 1 && wr_value >= NS_PER_SEC;
      RegTimeStep: wr_err_o = wr_sel.index == 0 && wr_value >= NS_PER_SEC;
      default: wr_err_o = 1'b0;
    endcase
    wr_ok = wr_en_i && wr_hit_o && !wr_err_o;
    irq_clear = '0;
    if (wr_ok && wr_sel.kind == RegIrqStatus) irq_clear = wr_strobed[NUM_IRQ-1:0];
  end

  // Global registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      age_period_q <= '0;
      ct_late_count_q <= '0;
      reserve_exp_q <= ReserveReset;
      reserve_pre_q <= ReserveReset;
      adm_headroom_q <= HeadroomReset;
      class_threshold_q <= {NUM_CLASSES{CellThresholdReset}};
      queue_cell_threshold_q <= {NUM_CLASSES{CellThresholdReset}};
      queue_frame_threshold_q <= {NUM_CLASSES{FrameThresholdReset}};
      desc_reserve_q <= DescReserveReset;
    end else begin
      irq_status_q <= irq_status_q & ~irq_clear | irq_set_i;
      ct_late_count_q <= ct_late_count_q + 32'(ct_late_i);

      if (wr_ok) begin
        unique case (wr_sel.kind)
          RegIrqEnable: irq_enable_q <= wr_value[NUM_IRQ-1:0];
          RegAgePeriod: age_period_q <= wr_value;
          RegReserveExp: reserve_exp_q <= wr_value[CELL_CNT_W-1:0];
          RegReservePre: reserve_pre_q <= wr_value[CELL_CNT_W-1:0];
          RegAdmHeadroom: adm_headroom_q <= wr_value[CELL_CNT_W-1:0];
          RegDescReserve: desc_reserve_q <= wr_value[DESC_CNT_W-1:0];
          RegClassThreshold:
          class_threshold_q[wr_sel.index[CLASS_W-1:0]] <= wr_value[CELL_CNT_W-1:0];
          RegQueueCellThreshold:
          queue_cell_threshold_q[wr_sel.index[CLASS_W-1:0]] <= wr_value[CELL_CNT_W-1:0];
          RegQueueFrameThreshold:
          queue_frame_threshold_q[wr_sel.index[CLASS_W-1:0]] <= wr_value[DESC_CNT_W-1:0];
          default: ;
        endcase
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // Time registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_incr_q <= TimeIncrReset;
      time_set_q <= '0;
      step_sec_q <= '0;
      step_ns_q <= '0;
      step_neg_q <= 1'b0;
      capture_q <= 1'b0;
      capture_now_q <= 1'b0;
      set_q <= 1'b0;
      step_q <= 1'b0;
      time_cap_q <= '0;
    end else begin
      capture_q <= 1'b0;
      set_q <= 1'b0;
      step_q <= 1'b0;
      if (wr_ok) begin
        unique case (wr_sel.kind)
          RegTimeCtrl: begin
            capture_q <= wr_strobed[TimeCtrlCapture];
            set_q <= wr_strobed[TimeCtrlSet];
            step_q <= wr_strobed[TimeCtrlStep] && !wr_strobed[TimeCtrlSet];
          end
          RegTimeIncr: time_incr_q <= wr_value[23:0];
          RegTimeSet: begin
            unique case (wr_sel.index[1:0])
              2'd0: time_set_q.frac <= wr_value[FRAC_W-1:0];
              2'd1: time_set_q.ns <= wr_value;
              2'd2: time_set_q.sec[31:0] <= wr_value;
              default: time_set_q.sec[SEC_W-1:32] <= wr_value[SEC_W-33:0];
            endcase
          end
          RegTimeStep: begin
            unique case (wr_sel.index[1:0])
              2'd0: step_ns_q <= wr_value;
              2'd1: step_sec_q[31:0] <= wr_value;
              default: begin
                step_sec_q[SEC_W-1:32] <= wr_value[SEC_W-33:0];
                step_neg_q <= wr_value[StepNegBit];
              end
            endcase
          end
          default: ;
        endcase
      end

      capture_now_q <= capture_q;
      if (capture_now_q) time_cap_q <= time_i;
    end
  end

  always_comb begin
    time_ctl_o.incr_ns = time_incr_q[IncrNsLsb+:8];
    time_ctl_o.incr_frac = time_incr_q[FRAC_W-1:0];
    time_ctl_o.set = set_q;
    time_ctl_o.set_value = time_set_q;
    time_ctl_o.step = step_q;
    time_ctl_o.step_neg = step_neg_q;
    time_ctl_o.step_sec = step_sec_q;
    time_ctl_o.step_ns = step_ns_q;
  end

  // Port registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        enable_q[p] <= 1'b0;
        speed_q[p] <= p < NUM_FAST_PORTS ? SPEED_25G : SPEED_10G;
        ingress_filter_q[p] <= 1'b0;
        accept_q[p] <= '0;
        sw_hold_q[p] <= 1'b0;
        preempt_q[p] <= '0;
        prio_map_q[p] <= PrioMapReset;
        pvid_q[p] <= PvidReset;
        default_pcp_q[p] <= '0;
        adm_threshold_q[p] <= CellThresholdReset;
        ct_enable_q[p] <= 1'b0;
        learn_enable_q[p] <= 1'b0;
        cbs_enable_q[p] <= '0;
        idle_slope_q[p] <= '0;
      end
    end else if (wr_ok) begin
      unique case (wr_sel.kind)
        RegPortCtrl: begin
          enable_q[wr_sel.index] <= wr_value[CtrlEnable];
          speed_q[wr_sel.index] <= bj_speed_e'(wr_value[CtrlSpeedLsb+:2]);
          ingress_filter_q[wr_sel.index] <= wr_value[CtrlFilter];
          accept_q[wr_sel.index] <= wr_value[CtrlAcceptLsb+:2];
          sw_hold_q[wr_sel.index] <= wr_value[CtrlSwHold];
          ct_enable_q[wr_sel.index] <= wr_value[CtrlCutThrough];
          learn_enable_q[wr_sel.index] <= wr_value[CtrlLearn];
        end
        RegPortPreempt: preempt_q[wr_sel.index] <= wr_value[NUM_CLASSES-1:0];
        RegPortPrioMap: prio_map_q[wr_sel.index] <= wr_value[NUM_CLASSES*CLASS_W-1:0];
        RegPortVlan: begin
          pvid_q[wr_sel.index] <= wr_value[VID_W-1:0];
          default_pcp_q[wr_sel.index] <= wr_value[VlanPcpLsb+:PCP_W];
        end
        RegPortAdmThreshold: adm_threshold_q[wr_sel.index] <= wr_value[CELL_CNT_W-1:0];
        RegPortCbsEnable: cbs_enable_q[wr_sel.index] <= wr_value[NUM_CLASSES-1:0];
        RegPortIdleSlope: idle_slope_q[wr_sel.index][wr_sel.tclass] <= wr_value;
        default: ;
      endcase
    end
  end

  // Configuration out, straight from the registers
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_o.port[p].enable = enable_q[p];
      cfg_o.port[p].speed = speed_q[p];
      cfg_o.port[p].preempt = preempt_q[p];
      cfg_o.port[p].prio_map = prio_map_q[p];
      cfg_o.port[p].default_pcp = default_pcp_q[p];
      cfg_o.port[p].pvid = pvid_q[p];
      cfg_o.port[p].accept = bj_accept_e'(accept_q[p]);
      cfg_o.port[p].ingress_filter = ingress_filter_q[p];
      cfg_o.port[p].sw_hold = sw_hold_q[p];
      cfg_o.port[p].adm_threshold = adm_threshold_q[p];
      cfg_o.port[p].ct_enable = ct_enable_q[p];
      cfg_o.port[p].learn_enable = learn_enable_q[p];
      cfg_o.port[p].cbs_enable = cbs_enable_q[p];
      cfg_o.port[p].idle_slope = idle_slope_q[p];
    end
    cfg_o.age_period = age_period_q;
    cfg_o.reserve_exp = reserve_exp_q;
    cfg_o.reserve_pre = reserve_pre_q;
    cfg_o.adm_headroom = adm_headroom_q;
    cfg_o.class_threshold = class_threshold_q;
    cfg_o.queue_cell_threshold = queue_cell_threshold_q;
    cfg_o.queue_frame_threshold = queue_frame_threshold_q;
    cfg_o.desc_reserve = desc_reserve_q;
  end

  // Assertions
  `BJ_ASSERT(set_wins_over_step, !(set_q && step_q))
  `BJ_ASSERT(set_ns_in_range, time_set_q.ns < NS_PER_SEC)
  `BJ_ASSERT(step_ns_in_range, step_ns_q < NS_PER_SEC)
  `BJ_ASSERT(capture_follows, capture_q |=> capture_now_q)
  `BJ_ASSERT(
      no_speed_25g_on_slow_port,
      wr_ok && wr_sel.kind == RegPortCtrl && int'(wr_sel.index) >= NUM_FAST_PORTS |-> wr_value[CtrlSpeedLsb+:2] != SPEED_25G)
  `BJ_ASSERT_KNOWN(irq_known, irq_o)

endmodule
