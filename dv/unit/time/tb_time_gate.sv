// Unit test of the time counter against a cycle model

`timescale 1ns / 1ps

module tb_time_gate;
  import bj_pkg::*;

  localparam int NumCycles = 400_000;
  localparam int WatchdogCycles = NumCycles + 1000;
  localparam longint NsPerSec = 64'd1_000_000_000;
  localparam longint SecMask = (64'd1 << SEC_W) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bj_time_ctl_t ctl;
  bj_time_t time_out;

  int checks = 0;
  int cycle = 0;

  // What the run has to reach
  int wraps = 0;
  int sets = 0;
  int steps_fwd_carry = 0;
  int steps_back_borrow = 0;
  int steps_fwd = 0;
  int steps_back = 0;
  int set_and_step = 0;
  int double_carry = 0;

  always #1.5625 clk = ~clk;

  bj_time_gate dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .ctl_i (ctl),
      .time_o(time_out)
  );

  // Reference model
  longint model_sec;
  longint model_ns;
  longint model_frac;
  bj_time_ctl_t ctl_delay;

  task automatic model_step(input bj_time_ctl_t c);
    longint frac_total;
    longint ns_total;
    longint sec_total;
    if (c.set) begin
      model_sec  = longint'(c.set_value.sec);
      model_ns   = longint'(c.set_value.ns);
      model_frac = longint'(c.set_value.frac);
      sets++;
      if (c.step) set_and_step++;
      return;
    end
    frac_total = model_frac + longint'(c.incr_frac);
    ns_total   = model_ns + longint'(c.incr_ns) + frac_total / 65536;
    model_frac = frac_total % 65536;
    sec_total  = model_sec;
    if (c.step) begin
      if (c.step_neg) begin
        ns_total  = ns_total - longint'(c.step_ns);
        sec_total = sec_total - longint'(c.step_sec);
      end else begin
        ns_total  = ns_total + longint'(c.step_ns);
        sec_total = sec_total + longint'(c.step_sec);
      end
    end
    while (ns_total < 0) begin
      ns_total += NsPerSec;
      sec_total -= 1;
      if (c.step) steps_back_borrow++;
    end
    if (c.step && !c.step_neg && ns_total >= NsPerSec) steps_fwd_carry++;
    if (ns_total >= 2 * NsPerSec) double_carry++;
    if (!c.step && ns_total >= NsPerSec) wraps++;
    if (c.step) begin
      if (c.step_neg) steps_back++;
      else steps_fwd++;
    end
    sec_total += ns_total / NsPerSec;
    ns_total  = ns_total % NsPerSec;
    model_sec = sec_total & SecMask;
    model_ns  = ns_total;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_sec  <= 0;
      model_ns   <= 0;
      model_frac <= 0;
      ctl_delay  <= '0;
    end else begin
      model_step(ctl_delay);
      ctl_delay <= ctl;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: run did not end");
  end

  // Compare every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      checks++;
      if (time_out.sec != model_sec[SEC_W-1:0] || time_out.ns != model_ns[NS_W-1:0] ||
          time_out.frac != model_frac[FRAC_W-1:0]) begin
        $fatal(1, "cycle %0d: time %0d.%09d+%0d, model %0d.%09d+%0d", cycle, time_out.sec,
               time_out.ns, time_out.frac, model_sec, model_ns, model_frac);
      end
    end
  end

  // Stimulus helpers
  function automatic logic [NS_W-1:0] edge_ns();
    case ($urandom_range(
        0, 4
    ))
      0: return NS_W'(NsPerSec - 1 - longint'($urandom_range(0, 300)));
      1: return NS_W'($urandom_range(0, 300));
      2: return NS_W'(NsPerSec - 1);
      default: return NS_W'($urandom_range(0, 999_999_999));
    endcase
  endfunction

  function automatic logic [SEC_W-1:0] edge_sec();
    case ($urandom_range(
        0, 3
    ))
      0: return SEC_W'($urandom_range(0, 3));
      1: return SEC_W'(SecMask - longint'($urandom_range(0, 3)));
      default: return {16'($urandom), $urandom};
    endcase
  endfunction

  task automatic pick_incr();
    case ($urandom_range(
        0, 5
    ))
      0: begin
        ctl.incr_ns   = 8'd3;
        ctl.incr_frac = 16'h2000;
      end
      1: begin
        ctl.incr_ns   = 8'd255;
        ctl.incr_frac = 16'hFFFF;
      end
      2: begin
        ctl.incr_ns   = 8'd0;
        ctl.incr_frac = 16'h0001;
      end
      3: begin
        ctl.incr_ns   = 8'd8;
        ctl.incr_frac = 16'h0000;
      end
      default: begin
        ctl.incr_ns   = 8'($urandom);
        ctl.incr_frac = 16'($urandom);
      end
    endcase
  endtask

  initial begin
    int action;
    void'($urandom(32'h7153));
    ctl = '0;
    ctl.incr_ns = 8'd3;
    ctl.incr_frac = 16'h2000;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Plain counting from zero first
    repeat (2000) @(negedge clk);

    while (cycle < NumCycles) begin
      @(negedge clk);
      ctl.set  = 1'b0;
      ctl.step = 1'b0;
      action   = $urandom_range(0, 999);
      if (action < 2) begin
        pick_incr();
      end else if (action < 8) begin
        ctl.set = 1'b1;
        ctl.set_value.sec = edge_sec();
        ctl.set_value.ns = edge_ns();
        ctl.set_value.frac = 16'($urandom);
        ctl.step = $urandom_range(0, 3) == 0;
        ctl.step_ns = edge_ns();
      end else if (action < 20) begin
        ctl.step = 1'b1;
        ctl.step_neg = 1'($urandom);
        ctl.step_ns = edge_ns();
        ctl.step_sec = $urandom_range(0, 1) == 0 ? SEC_W'($urandom_range(0, 2)) : edge_sec();
      end else if (action < 22) begin
        // Back-to-back steps
        ctl.step = 1'b1;
        ctl.step_neg = 1'($urandom);
        ctl.step_ns = edge_ns();
        ctl.step_sec = SEC_W'($urandom_range(0, 1));
        @(negedge clk);
        ctl.step_neg = ~ctl.step_neg;
        ctl.step_ns  = edge_ns();
      end else if (action < 26) begin
        // Set next to a second boundary, then a step of almost a second
        ctl.set = 1'b1;
        ctl.set_value.sec = edge_sec();
        ctl.set_value.ns = action == 25 ? NS_W'($urandom_range(0, 20)) :
            NS_W'(NsPerSec - 1 - longint'($urandom_range(0, 20)));
        ctl.set_value.frac = 16'($urandom);
        @(negedge clk);
        ctl.set = 1'b0;
        ctl.step = 1'b1;
        ctl.step_neg = action == 25;
        ctl.step_ns = NS_W'(NsPerSec - 1 - longint'($urandom_range(0, 20)));
        ctl.step_sec = SEC_W'($urandom_range(0, 1));
      end else if (cycle == NumCycles / 2) begin
        // Reset in the middle of the run
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    @(negedge clk);
    ctl.set  = 1'b0;
    ctl.step = 1'b0;
    repeat (4) @(negedge clk);

    $display(
        "time run: %0d wraps, %0d sets (%0d with step), %0d forward steps (%0d carry, %0d double), %0d back steps (%0d borrow)",
        wraps, sets, set_and_step, steps_fwd, steps_fwd_carry, double_carry, steps_back,
        steps_back_borrow);
    if (wraps < 100 || sets < 100 || set_and_step < 10 || steps_fwd_carry < 100 ||
        double_carry < 20 || steps_back_borrow < 100)
      $fatal(1, "run did not reach every case");
    $display("PASS tb_time_gate: %0d checks", checks);
    $finish;
  end

endmodule
