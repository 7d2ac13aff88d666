// Loop-engine checker: the record and idle rules that the loop-engine proof assumes
`include "msl_assert.svh"

/* verilator coverage_off */
module msl_loop_record_checker
  import msl_pkg::*;
#(
    parameter  int unsigned NumChannels = msl_pkg::NumChannels,
    localparam int unsigned IndexW      = $clog2(NumChannels)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           rec_current_i,
    input epoch_rec_t                     rec_i,
    input chan_status_t [NumChannels-1:0] status_i,
    input logic         [NumChannels-1:0] pending_i,
    input logic         [NumChannels-1:0] busy_i,
    input logic                           intake_valid_i,
    input logic         [     IndexW-1:0] intake_index_i
);

  // Channels that are idle yet still hold a record somewhere in the engine
  logic [NumChannels-1:0] idle_holding;

  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      idle_holding[chan] = (status_i[chan].state == ChIdle)
          && (pending_i[chan] || busy_i[chan]
              || (intake_valid_i && (intake_index_i == IndexW'(chan))));
    end
  end

  `MSL_ASSERT(RecordForLiveChannel,
              rec_current_i |-> status_i[rec_i.chan[IndexW-1:0]].state != ChIdle, clk_i, rst_ni)
  `MSL_ASSERT(IdleChannelHoldsNoRecord, idle_holding == '0, clk_i, rst_ni)

endmodule
/* verilator coverage_on */
