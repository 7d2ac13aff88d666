// Residual-Doppler rotator of the search stream
`include "msl_assert.svh"

module msl_acq_rotator
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    stop_i,
    input  logic                    valid_i,
    input  logic        [SlotW-1:0] sample_i,
    input  stream_tag_t             tag_i,
    input  logic        [ NcoW-1:0] rot_inc_i,
    // octant stage, where the delay line is loaded
    output logic                    mid_valid_o,
    output stream_tag_t             mid_tag_o,
    // rotated sample
    output logic                    valid_o,
    output stream_tag_t             tag_o,
    output wipe_t                   ri_o,
    output wipe_t                   rq_o
);

  // Phase
  logic [NcoW-1:0] phase_q;
  logic [NcoW-1:0] phase;

  assign phase = tag_i.unit_first ? '0 : phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (valid_i) begin
      phase_q <= phase + rot_inc_i;
    end
  end

  // Octant stage
  logic                    valid1_q;
  stream_tag_t             tag1_q;
  logic        [SlotW-1:0] sample1_q;
  logic        [TrigW-1:0] octant1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid_i && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    tag1_q    <= tag_i;
    sample1_q <= sample_i;
    octant1_q <= phase[NcoW-1-:TrigW];
  end

  // Rotation
  sample_slot_t               slot;
  logic         [2*WipeW-1:0] rotated;

  assign slot = sample_slot_t'(sample1_q);
  assign rotated = rotate(
      sample_level(slot.i_sign, slot.i_mag), sample_level(slot.q_sign, slot.q_mag), octant1_q
  );

  logic        valid2_q;
  stream_tag_t tag2_q;
  wipe_t       ri2_q;
  wipe_t       rq2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    tag2_q <= tag1_q;
    ri2_q  <= rotated[2*WipeW-1-:WipeW];
    rq2_q  <= rotated[WipeW-1:0];
  end

  assign mid_valid_o = valid1_q;
  assign mid_tag_o   = tag1_q;
  assign valid_o     = valid2_q;
  assign tag_o       = tag2_q;
  assign ri_o        = ri2_q;
  assign rq_o        = rq2_q;

  `MSL_ASSERT_KNOWN(ValidKnown, valid_o, clk_i, rst_ni)
  `MSL_ASSERT(ValidAfterTwo, $past(valid_i && !stop_i, 2) && $past(!stop_i) |-> valid_o, clk_i,
              rst_ni)
  `MSL_ASSERT(ValidFromInput, valid_o |-> $past(valid_i, 2), clk_i, rst_ni)
  `MSL_ASSERT(TagPassed, valid_o |-> tag_o == $past(tag_i, 2), clk_i, rst_ni)

endmodule
