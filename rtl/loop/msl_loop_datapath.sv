// Closed-loop datapath of the loop engine: window sums, discriminators, lock and mode, filters
`include "msl_assert.svh"

module msl_loop_datapath
  import msl_pkg::*;
  import msl_loop_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       valid_i,
    input  loop_work_t work_i,
    output logic       valid_o,
    output loop_work_t work_o
);

  logic       window_valid;
  loop_work_t window_work;
  logic       disc_valid;
  loop_work_t disc_work;
  logic       lock_valid;
  loop_work_t lock_work;

  msl_loop_window u_window (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .work_i (work_i),
      .valid_o(window_valid),
      .work_o (window_work)
  );

  msl_loop_disc u_disc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(window_valid),
      .work_i (window_work),
      .valid_o(disc_valid),
      .work_o (disc_work)
  );

  msl_loop_lock u_lock (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(disc_valid),
      .work_i (disc_work),
      .valid_o(lock_valid),
      .work_o (lock_work)
  );

  msl_loop_filter u_filter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lock_valid),
      .work_i (lock_work),
      .valid_o(valid_o),
      .work_o (work_o)
  );

endmodule
