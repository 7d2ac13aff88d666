// Closed-loop datapath of the loop engine: window sums, discriminators, lock and mode, filters
//
// The stages only carry what a later stage computes with. Words that pass through unchanged for
// many stages wait in delay rings instead: the record and its bit-sync report until the loop
// stage, the finished window and cell sums from the window end, and the register values until
// the lock stage.
`include "msl_assert.svh"

module msl_loop_datapath
  import msl_pkg::*;
  import msl_loop_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         sleep_i,
    input  logic         valid_i,
    input  loop_in_t     work_i,
    output logic         valid_o,
    output loop_result_t work_o,
    output loop_late_t   late_o,
    input  logic         rate_valid_i,
    output logic         rate_ready_o,
    input  rate_op_t     rate_i,
    output logic         rate_valid_o,
    output rate_result_t rate_o
);

  localparam int unsigned LockStart = WindowLatency + DiscLatency;
  localparam int unsigned Latency = DatapathLatency;

  settings_t   settings;
  logic        window_valid;
  window_out_t window_work;
  logic        disc_valid;
  disc_out_t   disc_work;
  logic        lock_valid;
  lock_out_t   lock_work;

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
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (disc_valid),
      .work_i    (disc_work),
      .settings_i(settings),
      .valid_o   (lock_valid),
      .work_o    (lock_work)
  );

  msl_loop_filter u_filter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (lock_valid),
      .work_i      (lock_work),
      .valid_o     (valid_o),
      .work_o      (work_o),
      .rate_valid_i(rate_valid_i),
      .rate_ready_o(rate_ready_o),
      .rate_i      (rate_i),
      .rate_valid_o(rate_valid_o),
      .rate_o      (rate_o)
  );

  // Delay rings
  record_slot_t record_slot;

  assign record_slot = '{rec: work_i.rec, sync: work_i.sync};

  msl_loop_delay #(
      .WIDTH($bits(record_slot_t)),
      .DELAY(Latency)
  ) u_record_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(sleep_i),
      .write_i(valid_i),
      .data_i (record_slot),
      .read_i (valid_o),
      .data_o (late_o.record)
  );

  msl_loop_delay #(
      .WIDTH($bits(window_slot_t)),
      .DELAY(Latency - WindowLatency)
  ) u_window_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(sleep_i),
      .write_i(window_valid),
      .data_i (window_work.sums),
      .read_i (valid_o),
      .data_o (late_o.window)
  );

  msl_loop_delay #(
      .WIDTH($bits(settings_t)),
      .DELAY(LockStart)
  ) u_settings_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(sleep_i),
      .write_i(valid_i),
      .data_i (work_i.settings),
      .read_i (disc_valid),
      .data_o (settings)
  );

endmodule
