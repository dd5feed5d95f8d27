// One gate control list: a port's gates or one stream gate

`include "bj_assert.svh"

// The list keeps its admin and operational copies in two banks (bj_gate_store)
// and flips between them at each swap, then copies the new list back so that
// the admin copy reads as it was written. Its parameters sit in the shared
// parameter RAMs (bj_gate_params), which copy them into the pending bank when
// a config change is accepted, and the list keeps only what its walkers read.
// It then runs the close offset passes (port lists), waits for the change time
// from the calculator and hands it to the walkers. Port lists add the hold
// walker (bj_gate_hold) and a time to close unit.
module bj_gate_list
  import bj_pkg::*;
  import bj_gate_pkg::*;
#(
    parameter bit PORT = 1'b1,
    parameter int ENTRIES = PORT ? GCL_ENTRIES : SGCL_ENTRIES,
    parameter bit SHARED = !PORT,
    localparam int Walkers = PORT ? 2 : 1,
    localparam int IdxW = $clog2(ENTRIES),
    localparam int LenW = IdxW + 1,
    localparam int RowW = PORT ? PORT_ROW_W : SGATE_ENTRY_W,
    localparam int EntryW = PORT ? PORT_ENTRY_W : SGATE_ENTRY_W,
    localparam int StateW = PORT ? NUM_CLASSES : 2 + CLASS_W,
    localparam int CloseW = $bits(bj_close_row_t)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  bj_slot_t                                      ahead_i,
    // Registers and table
    input  bj_list_reg_req_t                              reg_req_i,
    output logic             [           31:0]            reg_rdata_o,
    output logic                                          reg_err_o,
    input  bj_list_tbl_req_t                              tbl_req_i,
    output logic                                          tbl_done_o,
    output logic                                          tbl_err_o,
    output logic             [           63:0]            tbl_rdata_o,
    // Parameter RAMs and calculator
    output logic                                          oper_sel_o,
    output logic                                          change_sel_o,
    output logic                                          copy_req_o,
    input  logic                                          copy_done_i,
    input  bj_gate_admin_t                                copy_i,
    input  logic                                          cycle_we_i,
    input  logic                                          cycle_zero_i,
    output logic                                          math_req_o,
    input  logic                                          math_gnt_i,
    input  logic                                          math_done_i,
    input  logic                                          step_done_i,
    input  bj_math_rsp_t                                  math_rsp_i,
    input  bj_laps_t                                      math_laps_i,
    output logic                                          active_o,
    output logic                                          pending_o,
    // Next-change calculators, main walker first
    output logic             [    Walkers-1:0]            calc_req_o,
    output logic             [    Walkers-1:0]            calc_urgent_o,
    output bj_calc_job_t     [    Walkers-1:0]            calc_job_o,
    input  logic             [    Walkers-1:0]            calc_gnt_i,
    input  logic             [    Walkers-1:0]            calc_rsp_valid_i,
    input  bj_calc_rsp_t     [    Walkers-1:0]            calc_rsp_i,
    // Time step and set
    input  logic                                          shift_i,
    input  logic                                          set_stop_i,
    // Gates
    output logic             [     StateW-1:0]            state_o,
    output logic                                          hold_o,
    output logic             [NUM_CLASSES-1:0][TTC_W-1:0] ttc_o,
    output logic                                          tick_o,
    output logic                                          change_done_o,
    output logic                                          config_err_o,
    output logic                                          init_done_o,
    // RAM of the group, for a shared list
    output logic                                          ext_rd_req_o,
    output logic                                          ext_rd_urgent_o,
    output logic             [           IdxW:0]          ext_rd_addr_o,
    input  logic                                          ext_rd_gnt_i,
    input  logic             [           RowW-1:0]        ext_rdata_i,
    output logic                                          ext_wr_req_o,
    output logic             [           IdxW:0]          ext_wr_addr_o,
    output logic             [           RowW-1:0]        ext_wr_data_o,
    input  logic                                          ext_wr_gnt_i,
    input  logic                                          ext_init_done_i
);

  localparam int NumReaders = 4;
  localparam int RdMain = 0;
  localparam int RdAdvance = 1;
  localparam int RdSwap = 2;
  localparam int RdPass = 3;

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseCopy,
    PhasePass,
    PhaseMathReq,
    PhaseMathRun,
    PhasePend
  } phase_e;

  // Control and parameters
  logic enable_q;
  logic [StateW-1:0] admin_states_q;
  logic [LenW-1:0] admin_len;
  logic [30:0] pend_advance_q;
  logic [30:0] oper_advance_q;
  phase_e phase_q;
  logic cancel_q;
  logic self_pend_q;
  logic advance_swapped_q;
  logic oper_sel_q;
  logic [1:0][LenW-1:0] bank_len_q;
  logic [1:0][31:0] bank_cycle_q;
  logic [1:0][31:0] bank_ext_q;
  bj_slot_t cct_q;
  bj_laps_t laps_q;
  bj_laps_t laps_d;
  bj_slot_t wake;
  logic cct_near;
  logic cct_near_q;
  bj_slot_t ahead_slot;
  bj_slot_t cct_slot;
  bj_slot_t cct_advance_q;
  logic change_sel_q;
  logic config_err_q;
  logic [1:0] resched_q;
  logic step_have_q;
  bj_slot_t step_cct_q;
  bj_laps_t step_laps_q;
  logic change_done_q;
  logic config_err_evt_q;

  // Copy-back and initialization
  logic copy_q;
  logic init_done;

  // RAM ports
  logic [1:0][RowW-1:0] ram_rdata;
  logic [NumReaders-1:0] rd_req;
  logic [NumReaders-1:0] rd_bank;
  logic [NumReaders-1:0][IdxW-1:0] rd_idx;
  logic [NumReaders-1:0] rd_gnt;

  // Walkers
  logic main_running;
  logic main_bank;
  logic [IdxW-1:0] main_idx;
  logic main_fire;
  logic main_fire_start;
  logic main_fire_swap;
  logic [EntryW-1:0] main_load_row;
  logic main_load_bank;
  logic main_skip;
  bj_slot_t main_start_time;
  logic [EntryW-1:0] main_nxt_row;
  logic main_fetch;
  logic [1:0][EntryW-1:0] walk_rdata;
  logic swap_rd_q;
  logic swap_data_q;
  logic swap_valid_q;
  logic [EntryW-1:0] swap_row_q;
  logic walker_stop;
  logic cct_load;
  logic pend_visible;
  logic pend_bank;
  logic main_swap;
  logic real_swap;
  logic advance_fire_swap;
  logic advance_running;

  // Passes
  logic pass_start;
  logic pass_busy;
  logic pass_done;
  logic pass_we;
  logic [IdxW-1:0] pass_widx;
  logic [RowW-1:0] pass_wdata;
  logic [NUM_CLASSES-1:0] first_never;
  logic [NUM_CLASSES-1:0][INTERVAL_W-1:0] first_close;

  // Gates
  logic [StateW-1:0] state_q;
  logic [StateW-1:0] state_d;
  logic tick_q;
  logic hold_q;
  logic locked;

  assign locked = phase_q != PhaseIdle || copy_q || cancel_q;

  // Walkers see the change time modulo the slot width, and only once it is
  // less than 2^NEAR_W ns ahead of them. A change time further out keeps a
  // count of the 2^NEAR_W ns laps to it and a wake-up at the start of the
  // last of them, which moves one lap on each time it passes.
  assign ahead_slot = ahead_i;
  assign cct_slot = cct_q;
  assign wake = cct_q - {laps_q[SLOT_W-NEAR_W-1:0], NEAR_W'(0)};
  assign laps_d = laps_q != '0 && !slot_ge(wake, ahead_i) ? laps_q - 1'b1 : laps_q;
  assign cct_near = laps_d == '0;
  assign pend_visible = (phase_q == PhasePend || self_pend_q) && !cancel_q;
  assign pend_bank = self_pend_q ? oper_sel_q : !oper_sel_q;
  assign walker_stop = !enable_q || set_stop_i;
  assign cct_load = phase_q == PhaseMathRun && math_done_i || shift_i && step_have_q;
  assign main_swap = main_fire_swap;
  assign real_swap = main_swap && !self_pend_q;

  // Registers
  logic ctrl_accept;
  logic ctrl_bad;
  logic err_clear;
  logic [GATE_STATUS_W-1:0] status_word;

  assign status_word = {
    phase_q == PhasePend && !cancel_q,
    PORT && hold_q,
    locked,
    config_err_q,
    main_running,
    phase_q != PhaseIdle && !cancel_q
  };

  bj_gate_regs #(
      .PORT   (PORT),
      .ENTRIES(ENTRIES)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reg_req_i     (reg_req_i),
      .reg_rdata_o   (reg_rdata_o),
      .reg_err_o     (reg_err_o),
      .locked_i      (locked),
      .init_done_i   (init_done),
      .enable_o      (enable_q),
      .admin_states_o(admin_states_q),
      .admin_len_o   (admin_len),
      .cycle_we_i    (cycle_we_i),
      .cycle_zero_i  (cycle_zero_i),
      .request_o     (ctrl_accept),
      .request_bad_o (ctrl_bad),
      .err_clear_o   (err_clear),
      .status_i      (status_word),
      .oper_states_i (state_q),
      .oper_len_i    (bank_len_q[oper_sel_q]),
      .oper_entry_i  (main_idx)
  );

  // Config change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q           <= PhaseIdle;
      cancel_q          <= 1'b0;
      self_pend_q       <= 1'b0;
      advance_swapped_q <= 1'b0;
      pend_advance_q    <= '0;
      oper_advance_q    <= '0;
      oper_sel_q        <= 1'b0;
      bank_len_q        <= '0;
      bank_cycle_q      <= '0;
      bank_ext_q        <= '0;
      cct_q             <= '0;
      laps_q            <= '0;
      cct_near_q        <= 1'b0;
      cct_advance_q     <= '0;
      change_sel_q      <= 1'b0;
      config_err_q      <= 1'b0;
      resched_q         <= '0;
      step_have_q       <= 1'b0;
      step_cct_q        <= '0;
      step_laps_q       <= '0;
      change_done_q     <= 1'b0;
      config_err_evt_q  <= 1'b0;
    end else begin
      change_done_q <= 1'b0;
      config_err_evt_q <= 1'b0;
      resched_q <= {resched_q[0], 1'b0};
      cct_advance_q <= cct_slot -
          (self_pend_q ? bj_slot_t'(oper_advance_q) : bj_slot_t'(pend_advance_q));

      // A change time that comes within reach of the walkers' slots wakes
      // them as a new change time would. Right after a load the load's own
      // reschedule does that.
      cct_near_q <= cct_near;
      laps_q     <= laps_d;
      if (cct_near && !cct_near_q && !resched_q[0] && pend_visible) resched_q[0] <= 1'b1;

      if (err_clear) config_err_q <= 1'b0;

      // Request
      if (ctrl_accept) begin
        if (ctrl_bad) begin
          config_err_q     <= 1'b1;
          config_err_evt_q <= 1'b1;
        end else begin
          phase_q <= PhaseCopy;
        end
      end

      // The parameter RAMs answer with the admin parameters in the next cycle
      if (copy_done_i) begin
        if (PORT) pend_advance_q <= copy_i.advance;
        bank_len_q[!oper_sel_q]   <= admin_len;
        bank_cycle_q[!oper_sel_q] <= copy_i.cycle;
        bank_ext_q[!oper_sel_q]   <= copy_i.ext;
      end

      unique case (phase_q)
        PhaseCopy: begin
          if (copy_done_i) phase_q <= cancel_q ? PhaseIdle : PORT ? PhasePass : PhaseMathReq;
        end
        PhasePass:    if (pass_done) phase_q <= cancel_q ? PhaseIdle : PhaseMathReq;
        PhaseMathReq: if (math_gnt_i) phase_q <= PhaseMathRun;
        PhaseMathRun: begin
          if (math_done_i) begin
            phase_q         <= cancel_q ? PhaseIdle : PhasePend;
            cct_q           <= math_rsp_i.start_sched[SLOT_W-1:0];
            laps_q          <= math_laps_i;
            change_sel_q    <= !change_sel_q;
            self_pend_q     <= 1'b0;
            resched_q[0]    <= 1'b1;
          end
        end
        default:      ;
      endcase
      if (cancel_q && (phase_q == PhaseIdle || phase_q == PhasePend ||
                       phase_q == PhaseMathReq)) begin
        cancel_q <= 1'b0;
        phase_q  <= PhaseIdle;
      end

      // Step: the result is staged and taken in the cycle the counter moves.
      // Its change time waits in the unseen change row until then.
      if (step_done_i) begin
        step_have_q <= 1'b1;
        step_cct_q  <= math_rsp_i.start_sched[SLOT_W-1:0];
        step_laps_q <= math_laps_i;
      end
      if (shift_i && step_have_q) begin
        step_have_q  <= 1'b0;
        cct_q        <= step_cct_q;
        laps_q       <= step_laps_q;
        resched_q[0] <= 1'b1;
        if (phase_q == PhasePend) begin
          change_sel_q <= !change_sel_q;
        end else begin
          self_pend_q <= 1'b1;
        end
      end

      // Swaps
      if (advance_fire_swap) advance_swapped_q <= 1'b1;
      if (main_swap) begin
        advance_swapped_q <= 1'b0;
        // A step taken in the cycle of the swap must not be lost, so its new
        // cycle start stays pending as a restart of the list just started
        self_pend_q       <= shift_i && step_have_q;
        if (!self_pend_q) begin
          phase_q        <= PhaseIdle;
          oper_sel_q     <= !oper_sel_q;
          oper_advance_q <= pend_advance_q;
          change_done_q  <= 1'b1;
        end
      end

      // Stop
      if (walker_stop && (main_running || pend_visible || phase_q != PhaseIdle)) begin
        self_pend_q       <= 1'b0;
        advance_swapped_q <= 1'b0;
        step_have_q       <= 1'b0;
        if (phase_q == PhaseCopy || phase_q == PhasePass || phase_q == PhaseMathRun) begin
          cancel_q <= 1'b1;
        end else begin
          phase_q <= PhaseIdle;
        end
        if (set_stop_i) begin
          config_err_q     <= 1'b1;
          config_err_evt_q <= 1'b1;
        end
      end
    end
  end

  assign pass_start = copy_done_i && PORT;

  // Calculator and step scan
  assign math_req_o   = phase_q == PhaseMathReq && !cancel_q;
  assign active_o     = enable_q && (main_running || phase_q == PhasePend) && !cancel_q;
  assign pending_o    = phase_q == PhasePend;
  assign copy_req_o   = ctrl_accept && !ctrl_bad;
  assign oper_sel_o   = oper_sel_q;
  assign change_sel_o = change_sel_q;

  // Entry 0 of the pending bank, kept ready for the swap comparators
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_rd_q    <= 1'b0;
      swap_data_q  <= 1'b0;
      swap_valid_q <= 1'b0;
      swap_row_q   <= '0;
    end else begin
      swap_data_q <= rd_gnt[RdSwap];
      if (rd_gnt[RdSwap]) swap_rd_q <= 1'b0;
      if (swap_data_q) begin
        swap_row_q   <= ram_rdata[pend_bank][EntryW-1:0];
        swap_valid_q <= 1'b1;
      end
      if (resched_q[0]) begin
        swap_rd_q    <= 1'b1;
        swap_valid_q <= 1'b0;
      end
      // The row and the change times are stale until the fetch that follows
      // every new change time. We drop the row as the change time loads,
      // because the walkers are still armed with the old time in the next
      // cycle and would swap to the new list there.
      if (!pend_visible || cct_load) swap_valid_q <= 1'b0;
    end
  end

  assign rd_req[RdSwap]  = swap_rd_q;
  assign rd_bank[RdSwap] = pend_bank;
  assign rd_idx[RdSwap]  = '0;

  bj_gate_store #(
      .ENTRIES    (ENTRIES),
      .WIDTH      (RowW),
      .ENTRY_W    (EntryW),
      .SHARED     (SHARED),
      .NUM_READERS(NumReaders)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .oper_sel_i     (oper_sel_q),
      .locked_i       (locked),
      .rd_req_i       (rd_req),
      .rd_bank_i      (rd_bank),
      .rd_idx_i       (rd_idx),
      .rd_gnt_o       (rd_gnt),
      .rdata_o        (ram_rdata),
      .pass_we_i      (pass_we),
      .pass_widx_i    (pass_widx),
      .pass_wdata_i   (pass_wdata),
      .copy_start_i   (real_swap),
      .copy_busy_o    (copy_q),
      .tbl_req_i      (tbl_req_i),
      .tbl_done_o     (tbl_done_o),
      .tbl_err_o      (tbl_err_o),
      .tbl_rdata_o    (tbl_rdata_o),
      .ext_rd_req_o   (ext_rd_req_o),
      .ext_rd_urgent_o(ext_rd_urgent_o),
      .ext_rd_addr_o  (ext_rd_addr_o),
      .ext_rd_gnt_i   (ext_rd_gnt_i),
      .ext_rdata_i    (ext_rdata_i),
      .ext_wr_req_o   (ext_wr_req_o),
      .ext_wr_addr_o  (ext_wr_addr_o),
      .ext_wr_data_o  (ext_wr_data_o),
      .ext_wr_gnt_i   (ext_wr_gnt_i),
      .ext_init_done_i(ext_init_done_i),
      .init_done_o    (init_done)
  );

  // Walkers read the entry only, not the close offsets above it
  assign walk_rdata[0] = ram_rdata[0][EntryW-1:0];
  assign walk_rdata[1] = ram_rdata[1][EntryW-1:0];

  // Main walker
  bj_gate_walker #(
      .ENTRIES(ENTRIES),
      .WIDTH  (EntryW)
  ) u_main (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ahead_i         (ahead_slot),
      .stop_i          (walker_stop),
      .resched_i       (resched_q[1]),
      .pend_i          (pend_visible && cct_near_q),
      .cct_i           (cct_slot),
      .pend_bank_i     (pend_bank),
      .swap_row_i      (swap_row_q),
      .swap_row_valid_i(swap_valid_q),
      .len_i           (bank_len_q),
      .cycle_i         (bank_cycle_q),
      .ext_i           (bank_ext_q),
      .rd_req_o        (rd_req[RdMain]),
      .rd_bank_o       (rd_bank[RdMain]),
      .rd_idx_o        (rd_idx[RdMain]),
      .rd_gnt_i        (rd_gnt[RdMain]),
      .rdata_i         (walk_rdata),
      .calc_req_o      (calc_req_o[0]),
      .calc_urgent_o   (calc_urgent_o[0]),
      .calc_job_o      (calc_job_o[0]),
      .calc_gnt_i      (calc_gnt_i[0]),
      .calc_rsp_valid_i(calc_rsp_valid_i[0]),
      .calc_rsp_i      (calc_rsp_i[0]),
      .running_o       (main_running),
      .bank_o          (main_bank),
      .cur_idx_o       (main_idx),
      .fire_o          (main_fire),
      .fire_start_o    (main_fire_start),
      .fire_swap_o     (main_fire_swap),
      .skip_next_o     (main_skip),
      .load_row_o      (main_load_row),
      .load_bank_o     (main_load_bank),
      .start_o         (main_start_time),
      .nxt_row_o       (main_nxt_row),
      .fetch_o         (main_fetch)
  );

  // Gate state
  always_comb begin
    state_d = state_q;
    if (!enable_q) begin
      state_d = PORT ? '1 : admin_states_q;
    end else if (main_fire) begin
      state_d = StateW'(main_load_row[INTERVAL_W+:StateW]);
    end else if (!main_running || set_stop_i) begin
      state_d = admin_states_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateW'(admin_states_reset(PORT));
      tick_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      tick_q  <= main_fire && !walker_stop;
    end
  end

  assign state_o       = state_q;
  assign tick_o        = tick_q;
  assign change_done_o = change_done_q;
  assign config_err_o  = config_err_evt_q;
  assign init_done_o   = init_done;

  if (PORT) begin : g_port
    bj_port_entry_t [1:0] advance_rdata;

    assign advance_rdata[0] = bj_port_entry_t'(walk_rdata[0]);
    assign advance_rdata[1] = bj_port_entry_t'(walk_rdata[1]);

    bj_gate_hold #(
        .ENTRIES(ENTRIES)
    ) u_hold (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .ahead_i         (ahead_slot),
        .stop_i          (walker_stop),
        .resched_i       (resched_q[1]),
        .pend_i          (pend_visible && cct_near_q && !advance_swapped_q),
        .cct_i           (cct_advance_q),
        .pend_bank_i     (pend_bank),
        .swap_row_i      (bj_port_entry_t'(swap_row_q)),
        .swap_row_valid_i(swap_valid_q),
        .len_i           (bank_len_q),
        .cycle_i         (bank_cycle_q),
        .ext_i           (bank_ext_q),
        .rd_req_o        (rd_req[RdAdvance]),
        .rd_bank_o       (rd_bank[RdAdvance]),
        .rd_idx_o        (rd_idx[RdAdvance]),
        .rd_gnt_i        (rd_gnt[RdAdvance]),
        .rdata_i         (advance_rdata),
        .calc_req_o      (calc_req_o[Walkers-1]),
        .calc_urgent_o   (calc_urgent_o[Walkers-1]),
        .calc_job_o      (calc_job_o[Walkers-1]),
        .calc_gnt_i      (calc_gnt_i[Walkers-1]),
        .calc_rsp_valid_i(calc_rsp_valid_i[Walkers-1]),
        .calc_rsp_i      (calc_rsp_i[Walkers-1]),
        .main_fire_i     (main_fire),
        .main_swap_i     (main_swap),
        .main_skip_i     (main_skip),
        .main_bank_i     (main_bank),
        .main_load_bank_i(main_load_bank),
        .main_load_row_i (bj_port_entry_t'(main_load_row)),
        .main_next_row_i (bj_port_entry_t'(main_nxt_row)),
        .running_o       (advance_running),
        .fire_swap_o     (advance_fire_swap),
        .hold_o          (hold_q)
    );

    // Close offsets of the committed list
    bj_gate_offsets #(
        .ENTRIES(ENTRIES)
    ) u_offsets (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .start_i      (pass_start),
        .len_i        (admin_len),
        .cycle_i      (copy_i.cycle),
        .rd_req_o     (rd_req[RdPass]),
        .rd_idx_o     (rd_idx[RdPass]),
        .rd_gnt_i     (rd_gnt[RdPass]),
        .rdata_i      (bj_port_row_t'(ram_rdata[!oper_sel_q])),
        .we_o         (pass_we),
        .widx_o       (pass_widx),
        .wdata_o      (pass_wdata),
        .busy_o       (pass_busy),
        .done_o       (pass_done),
        .first_never_o(first_never),
        .first_close_o(first_close)
    );
    assign rd_bank[RdPass] = !oper_sel_q;

    bj_close_row_t fetch_row;

    // Offsets of the next entry, read with it from the main walker's bank
    assign fetch_row = bj_close_row_t'(ram_rdata[main_bank][RowW-1-:CloseW]);

    bj_gate_ttc u_ttc (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .ahead_i     (ahead_slot),
        .enable_i    (enable_q),
        .clear_i     (walker_stop),
        .fire_i      (main_fire),
        .fire_start_i(main_fire_start),
        .fire_new_i  (main_swap && !self_pend_q),
        .start_i     (main_start_time),
        .fetch_i     (main_fetch),
        .fetch_row_i (fetch_row),
        .swap_valid_i(pend_visible),
        .swap_near_i (cct_near_q),
        .cct_i       (cct_slot),
        .swap_never_i(first_never),
        .swap_close_i(first_close),
        .open_d_i    (state_d),
        .ttc_o       (ttc_o)
    );

    `BJ_ASSERT(advance_leads, advance_running || !main_running || !enable_q)
  end else begin : g_stream
    assign advance_fire_swap = 1'b0;
    assign advance_running = 1'b0;
    assign rd_req[RdAdvance] = 1'b0;
    assign rd_bank[RdAdvance] = 1'b0;
    assign rd_idx[RdAdvance] = '0;
    assign rd_req[RdPass] = 1'b0;
    assign rd_bank[RdPass] = 1'b0;
    assign rd_idx[RdPass] = '0;
    assign pass_we = 1'b0;
    assign pass_widx = '0;
    assign pass_wdata = '0;
    assign pass_busy = 1'b0;
    assign pass_done = 1'b0;
    assign first_never = '0;
    assign first_close = '0;
    assign hold_q = 1'b0;
    assign ttc_o = '{default: TTC_NEVER};
  end

  assign hold_o = hold_q;

  // Assertions
  `BJ_ASSERT(swap_while_pending, main_swap |-> pend_visible)
  `BJ_ASSERT(grant_one_per_bank, $countones(rd_gnt) <= 2)
  `BJ_ASSERT_KNOWN(phase_known, phase_q)

endmodule
