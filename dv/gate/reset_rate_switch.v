// Reset from unknown state of the msl_rate_switch netlist, the smallest check of make gate-reset
`timescale 1ns / 1ps

module reset_rate_switch;
  reg clk_i, rst_ni, test_mode_i, clk_force_i;
  reg reg_req_valid_i, clearing_i, stream_break_i, pwr_on_i, acq_busy_i, sched_done_i;
  reg [48:0] reg_req_i;
  reg [31:0] write_block_i, stream_start_block_i;
  reg [1:0] fe_event_i;

  wire clk_en_o, reg_rsp_valid_o;
  wire [32:0] reg_rsp_o;
  wire [8:0] fe_arm_o;
  wire [97:0] sched_o;
  wire [82:0] host_o;
  wire [144:0] meas_o;

  msl_rate_switch u_dut (.*);

  // Checked outputs, sched_o and meas_o lead with their armed and go flags. fe_arm_o leads with
  // the arm level, host_o with armed and commit and ends with irq.
  wire [8:0] control = {clk_en_o, reg_rsp_valid_o, fe_arm_o[8], host_o[81], host_o[82], host_o[0],
                        sched_o[97:96], meas_o[144]};
  localparam NAMES = "clk_en_o reg_rsp_valid_o fe_arm_o.arm host_o.commit host_o.armed host_o.irq sched_o.armed sched_o.go meas_o.go";

  always #1.111 clk_i = (clk_i === 1'b0);

  integer cycle, errors;

  initial begin
    errors = 0;
    #1;
    {rst_ni, test_mode_i, clk_force_i, reg_req_valid_i, clearing_i, stream_break_i, pwr_on_i} = 0;
    {acq_busy_i, sched_done_i} = 0;
    {reg_req_i, write_block_i, stream_start_block_i, fe_event_i} = 0;

    repeat (8) @(negedge clk_i);
    for (cycle = -1; cycle < 256; cycle = cycle + 1) begin
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10) $display("RESET X at cycle %0d after release: %b", cycle, control);
      end
      if (cycle == -1) rst_ni = 1;
      @(negedge clk_i);
    end

    $display("RESET checked: %0s", NAMES);
    if (errors == 0) $display("RESET PASS");
    else $display("RESET FAIL: %0d cycles with an unknown control output", errors);
    $finish;
  end
endmodule
