// Measurement unit: the latch sequence, per-channel latch slots and measurement records
//
// msl_meas_latch keeps the latch sample and advances it once the writer is far enough past it.
// msl_meas_slots holds the NCO state that the lane leaves at the latch, joins it with the marked
// epoch record into a measurement record, and reports each latch complete. The lane hands back the
// latch with each slot, so a record keeps the latch it took across loads and advances.
`include "msl_assert.svh"

module msl_meas
  import msl_pkg::*;
  import msl_rs_pkg::rs_meas_t;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               mem_sleep_i,
    input  meas_cfg_t                          cfg_i,
    input  logic                               enable_set_i,
    input  rs_meas_t                           rs_i,
    input  sample_index_t                      sample_index_i,
    output meas_latch_t                        latch_o,
    output meas_hold_t       [NumChannels-1:0] hold_o,
    input  meas_slot_write_t                   slot_i,
    input  logic                               out_valid_i,
    input  data_out_t                          out_i,
    input  chan_status_t     [NumChannels-1:0] status_i,
    input  logic             [NumChannels-1:0] in_flight_i,
    output logic                               rec_valid_o,
    output record_t                            rec_o,
    output meas_done_t                         done_o,
    output logic                               busy_o
);

  // Latch sequence
  logic       advance;
  logic       latch_busy;

  msl_meas_latch u_latch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .enable_set_i  (enable_set_i),
      .rs_i          (rs_i),
      .sample_index_i(sample_index_i),
      .latch_valid_o (latch_o.valid),
      .latch_sample_o(latch_o.sample),
      .latch_after_o (latch_o.after),
      .latch_seq_o   (latch_o.seq),
      .latch_id_o    (latch_o.id),
      .advance_o     (advance),
      .busy_o        (latch_busy)
  );

  // Slots and records
  logic slots_busy;

  msl_meas_slots u_slots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mem_sleep_i   (mem_sleep_i),
      .enable_set_i  (enable_set_i),
      .advance_i     (advance),
      .seq_i         (latch_o.seq),
      .id_i          (latch_o.id),
      .sample_index_i(sample_index_i),
      .slot_valid_i  (slot_i.valid),
      .slot_i        (slot_i.slot),
      .out_valid_i   (out_valid_i),
      .out_i         (out_i),
      .status_i      (status_i),
      .in_flight_i   (in_flight_i),
      .hold_o        (hold_o),
      .rec_valid_o   (rec_valid_o),
      .rec_o         (rec_o),
      .done_seq_o    (done_o.seq),
      .done_count_o  (done_o.count),
      .done_o        (done_o.done),
      .busy_o        (slots_busy)
  );

  assign busy_o = latch_busy || slots_busy;

  // Assertions
  logic new_latch;

  assign new_latch = enable_set_i || advance;

  `MSL_ASSERT_KNOWN(StrobesKnown, {enable_set_i, slot_i.valid, out_valid_i}, clk_i, rst_ni)
  `MSL_ASSERT(SeqClearedOnEnable, $past(enable_set_i) |-> latch_o.seq == '0, clk_i, rst_ni)
  `MSL_ASSERT(SeqStepsOnAdvance, $changed(latch_o.seq) && !$past(enable_set_i) |-> $past(advance),
              clk_i,
              rst_ni)
  `MSL_ASSERT(SeqStepsByOne, !$past(enable_set_i) |-> latch_o.seq - $past(latch_o.seq) <= latch_seq_t'(1), clk_i,
              rst_ni)
  `MSL_ASSERT(IdStepsOnNewLatch, $past(new_latch) |-> latch_o.id == $past(latch_o.id) + 1'b1,
              clk_i, rst_ni)
  `MSL_ASSERT(IdHeldOtherwise, !$past(new_latch) |-> $stable(latch_o.id), clk_i, rst_ni)

endmodule
