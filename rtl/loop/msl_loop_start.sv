// Channel starts and rate-switch rescales of the loop engine
//
// A host start is taken when no record of its channel is pending or in flight. Both increments go
// through the datapath's rate multiplier in cycles without a record, the spacing rule is checked,
// and the Init command goes out to the scheduler. A rescale scales a channel's table entry with the
// increment scale of a rate switch while the request waits, and raises ready only once both
// increments are done.
`include "msl_assert.svh"

module msl_loop_start
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    // The formal proof narrows the channel count, so the package constant is shadowed here
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned NumChannels = msl_pkg::NumChannels,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned IndexW      = $clog2(NumChannels)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic         [           31:0] rate_k_i,
    input  logic         [           31:0] rs_rate_k_i,
    input  rs_scale_t                      rs_scale_i,
    input  logic                           rs_commit_i,
    input  logic                           rescale_valid_i,
    output logic                           rescale_ready_o,
    input  rescale_req_t                   rescale_i,
    input  logic                           start_valid_i,
    output logic                           start_ready_o,
    input  loop_start_t                    start_i,
    input  chan_status_t [NumChannels-1:0] status_i,
    input  logic         [NumChannels-1:0] pending_i,
    input  logic         [NumChannels-1:0] busy_i,
    input  logic                           intake_valid_i,
    input  logic         [     IndexW-1:0] intake_index_i,
    input  logic                           init_pending_i,
    input  logic signed  [      FreqW-1:0] if_freq_i,
    input  logic                           table_write_i,
    input  logic         [     IndexW-1:0] table_index_i,
    output logic                           entry_read_o,
    output logic         [     IndexW-1:0] entry_index_o,
    input  rates_t                         entry_rates_i,
    output logic                           start_clear_o,
    output logic         [     IndexW-1:0] start_index_o,
    output logic         [NumChannels-1:0] switched_o,
    output logic                           init_write_o,
    output logic         [     IndexW-1:0] init_index_o,
    output rates_t                         init_rates_o,
    output logic signed  [      FreqW-1:0] init_doppler_o,
    output logic                           rescale_write_o,
    output logic         [     IndexW-1:0] rescale_index_o,
    output rates_t                         rescale_rates_o,
    output logic                           cmd_valid_o,
    input  logic                           cmd_ready_i,
    output sched_cmd_t                     cmd_o,
    output logic                           rate_valid_o,
    input  logic                           rate_ready_i,
    output rate_op_t                       rate_o,
    input  logic                           rate_valid_i,
    input  rate_result_t                   rate_i,
    output logic                           busy_o
);

  localparam logic [FreqW:0] DopplerLimit = (FreqW + 1)'(1) << (FreqW - 9);

  typedef logic [IndexW-1:0] index_t;
  typedef logic [NumChannels-1:0] mask_t;

  logic   init_write;
  index_t init_index;
  rates_t init_rates;

  // Rescale state
  typedef enum logic [2:0] {
    RescaleIdle,
    RescaleCode,
    RescaleCarrier,
    RescaleWait,
    RescaleReady
  } rescale_state_e;

  rescale_state_e            rescale_state_q;
  index_t                    rescale_index;
  rates_t                    rescale_entry_q;
  rates_t                    rescale_rates;
  logic           [NcoW-1:0] rescale_code_q;
  logic           [NcoW-1:0] rescale_carr_q;
  logic                      rescale_code_done_q;
  logic                      rescale_stale_q;
  logic                      rescale_hit;
  logic                      rescale_accept;
  logic                      rescale_write;
  logic                      rescale_product_valid;
  logic           [NcoW-1:0] rescale_product;
  mask_t                     switched_q;

  // Rescale
  // We scale the entry while the request waits and raise ready only once both increments are
  // done, so the table takes the scaled entry at the handshake edge. A table write to the same
  // channel in between makes the result stale, and it is computed again.
  assign rescale_index = rescale_i.chan[IndexW-1:0];
  assign rescale_hit = (init_write && (init_index == rescale_index))
      || (table_write_i && (table_index_i == rescale_index));
  assign rescale_ready_o = (rescale_state_q == RescaleReady) && !rescale_stale_q && !rescale_hit;
  assign rescale_accept = rescale_valid_i && rescale_ready_o;
  assign rescale_write = rescale_accept && (rescale_i.gen == status_i[rescale_index].gen);
  assign rescale_rates = '{code_inc: rescale_code_q, carr_inc: rescale_carr_q};
  assign entry_read_o = (rescale_state_q == RescaleIdle) && rescale_valid_i;
  assign entry_index_o = rescale_index;

  logic rescale_request;
  logic rescale_go;

  assign rescale_request = (rescale_state_q == RescaleCode) || (rescale_state_q == RescaleCarrier);
  assign rescale_product_valid = rate_valid_i && (rate_i.owner == RateForRescale);
  assign rescale_product = rate_i.inc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rescale_state_q     <= RescaleIdle;
      rescale_code_done_q <= 1'b0;
      rescale_stale_q     <= 1'b0;
    end else begin
      // The code result can come back while the carrier operation still waits for a free cycle
      if (rescale_product_valid) begin
        rescale_code_done_q <= !rescale_code_done_q;
      end
      if (rescale_state_q == RescaleIdle) begin
        rescale_stale_q <= rescale_hit;
      end else if (rescale_hit) begin
        rescale_stale_q <= 1'b1;
      end

      unique case (rescale_state_q)
        RescaleIdle: begin
          if (rescale_valid_i) begin
            rescale_state_q <= RescaleCode;
          end
        end
        RescaleCode: begin
          if (rescale_go) begin
            rescale_state_q <= RescaleCarrier;
          end
        end
        RescaleCarrier: begin
          if (rescale_go) begin
            rescale_state_q <= RescaleWait;
          end
        end
        RescaleWait: begin
          if (rescale_product_valid && rescale_code_done_q) begin
            rescale_state_q <= RescaleReady;
          end
        end
        RescaleReady: begin
          if (rescale_accept || rescale_stale_q || !rescale_valid_i) begin
            rescale_state_q <= RescaleIdle;
          end
        end
        default: rescale_state_q <= RescaleIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((rescale_state_q == RescaleIdle) && rescale_valid_i) begin
      rescale_entry_q <= entry_rates_i;
    end
    if (rescale_product_valid && !rescale_code_done_q) begin
      rescale_code_q <= rescale_product;
    end
    if (rescale_product_valid && rescale_code_done_q) begin
      rescale_carr_q <= rescale_product;
    end
  end

  // Switched channels convert frequencies with the new rate constant until the commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switched_q <= '0;
    end else if (rs_commit_i) begin
      switched_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (init_write && (init_index == index_t'(c))) begin
          switched_q[c] <= 1'b0;
        end else if (rescale_write && (rescale_index == index_t'(c))) begin
          switched_q[c] <= 1'b1;
        end
      end
    end
  end

  // Start sequencing
  typedef enum logic [2:0] {
    StartIdle,
    StartCode,
    StartCarrier,
    StartProducts,
    StartScale,
    StartCompare,
    StartCommand
  } start_state_e;

  start_state_e              start_state_q;
  loop_start_t               start_q;
  logic         [      31:0] rate_k_q;
  logic                      code_done_q;
  logic         [  NcoW-1:0] code_inc_q;
  logic         [  NcoW-1:0] carr_inc_q;
  logic         [Inc15W-1:0] scaled_q;
  logic                      legal_q;
  logic                      product_valid;
  logic         [  NcoW-1:0] product_inc;
  logic                      start_blocked;
  logic                      start_accept;
  index_t                    start_index;
  logic signed  [   FreqW:0] doppler_diff_q;
  logic signed  [ FreqW-1:0] doppler_init_q;

  assign start_index = start_i.chan[IndexW-1:0];
  assign start_blocked = pending_i[start_index] || busy_i[start_index]
      || (intake_valid_i && (intake_index_i == start_index));
  assign start_ready_o = (start_state_q == StartIdle) && !start_blocked && !init_pending_i;
  assign start_accept = start_valid_i && start_ready_o;

  // Rate multiplier operations, a start ahead of a rescale
  logic start_request;
  logic start_go;

  assign start_request = (start_state_q == StartCode) || (start_state_q == StartCarrier);
  assign start_go      = start_request && rate_ready_i;
  assign rescale_go    = !start_request && rescale_request && rate_ready_i;
  assign product_valid = rate_valid_i && (rate_i.owner == RateForStart);
  assign product_inc   = rate_i.inc;
  assign rate_valid_o  = start_request || rescale_request;

  always_comb begin
    if (start_request) begin
      rate_o = '{
          owner: RateForStart,
          is_signed: start_state_q == StartCarrier,
          scale: 1'b0,
          freq: (start_state_q == StartCarrier) ? start_q.carr_freq : start_q.code_freq,
          rate_k: rate_k_q
      };
    end else begin
      rate_o = '{
          owner: RateForRescale,
          is_signed: rescale_state_q == RescaleCarrier,
          scale: 1'b1,
          freq:
          (
          rescale_state_q == RescaleCarrier
          ) ?
          rescale_entry_q.carr_inc
          :
          rescale_entry_q.code_inc,
          rate_k: rs_scale_i.inc_scale
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_state_q <= StartIdle;
      code_done_q   <= 1'b0;
    end else begin
      if (product_valid) begin
        code_done_q <= !code_done_q;
      end
      unique case (start_state_q)
        StartIdle: begin
          if (start_accept) begin
            start_state_q <= StartCode;
          end
        end
        StartCode: begin
          if (start_go) begin
            start_state_q <= StartCarrier;
          end
        end
        StartCarrier: begin
          if (start_go) begin
            start_state_q <= StartProducts;
          end
        end
        StartProducts: begin
          if (product_valid && code_done_q) begin
            start_state_q <= StartScale;
          end
        end
        StartScale:   start_state_q <= StartCompare;
        StartCompare: start_state_q <= StartCommand;
        StartCommand: begin
          if (cmd_ready_i) begin
            start_state_q <= StartIdle;
          end
        end
        default:      start_state_q <= StartIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_accept) begin
      start_q  <= start_i;
      rate_k_q <= switched_q[start_index] ? rs_rate_k_i : rate_k_i;
    end
    if (product_valid && !code_done_q) begin
      code_inc_q <= product_inc;
    end
    if (product_valid && code_done_q) begin
      carr_inc_q <= product_inc;
    end
    if (start_state_q == StartScale) begin
      scaled_q <= {code_inc_q, 4'b0000} - Inc15W'(code_inc_q);
    end
    if (start_state_q == StartCompare) begin
      legal_q <= spacing_legal(scaled_q, start_q.cfg.spacing_m1);
    end
  end

  // Initial Doppler, clamp(CH_CARR_FREQ - LOOP_IF, -2^23, 2^23 - 1) << 8
  always_ff @(posedge clk_i) begin
    if (start_state_q == StartScale) begin
      doppler_diff_q <= (FreqW + 1)'(start_q.carr_freq) - (FreqW + 1)'(if_freq_i);
    end
    if (start_state_q == StartCompare) begin
      if (doppler_diff_q >= $signed(DopplerLimit)) begin
        doppler_init_q <= {1'b0, {(FreqW - 1) {1'b1}}} & ~FreqW'(8'hFF);
      end else if (doppler_diff_q < -$signed(DopplerLimit)) begin
        doppler_init_q <= {1'b1, {(FreqW - 1) {1'b0}}};
      end else begin
        doppler_init_q <= FreqW'(doppler_diff_q) <<< 8;
      end
    end
  end

  // Init command
  assign cmd_valid_o = start_state_q == StartCommand;
  assign cmd_o = '{
          chan: start_q.chan,
          refuse: !legal_q || start_q.refuse,
          start_block: start_q.start_block,
          code_phase: start_q.code_phase,
          code_inc: code_inc_q,
          carr_phase: start_q.carr_phase,
          carr_inc: carr_inc_q,
          cfg: start_q.cfg
      };
  assign init_rates = '{code_inc: code_inc_q, carr_inc: carr_inc_q};
  assign init_index = start_q.chan[IndexW-1:0];

  // The scheduler accepts an Init only for a channel that is idle in status_i in the handshake
  // cycle. We write the table under the same condition, so a refused start never overwrites the
  // rates of a running channel.
  assign init_write = cmd_valid_o && cmd_ready_i && legal_q && !start_q.refuse
      && (status_i[start_q.chan[IndexW-1:0]].state == ChIdle);

  assign start_clear_o = start_accept && (status_i[start_index].state == ChIdle);
  assign start_index_o = start_index;
  assign switched_o = switched_q;
  assign init_write_o = init_write;
  assign init_index_o = init_index;
  assign init_rates_o = init_rates;
  assign init_doppler_o = doppler_init_q;
  assign rescale_write_o = rescale_write;
  assign rescale_index_o = rescale_index;
  assign rescale_rates_o = rescale_rates;
  assign busy_o = (start_state_q != StartIdle) || (rescale_state_q != RescaleIdle);

  // Reserved
  logic unused_inputs;

  assign unused_inputs = ^{start_i.chan, rescale_i.chan, rs_scale_i.dead};

  `MSL_ASSERT(StartChannelInRange, start_valid_i |-> 32'(start_i.chan) < NumChannels, clk_i, rst_ni)
  `MSL_ASSERT(InitNotBusy, init_write |-> !busy_i[init_index] && !pending_i[init_index], clk_i,
              rst_ni)
  `MSL_ASSERT_HANDSHAKE(CmdHandshake, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni)
  `MSL_ASSERT_HANDSHAKE(StartHandshake, start_valid_i, start_ready_o, start_i, clk_i, rst_ni)
  `MSL_ASSERT_HANDSHAKE(RescaleHandshake, rescale_valid_i, rescale_ready_o, rescale_i, clk_i,
                        rst_ni)
  `MSL_ASSERT(RescaleChannelInRange, rescale_valid_i |-> 32'(rescale_i.chan) < NumChannels, clk_i,
              rst_ni)
  `MSL_ASSERT(RescaleScaleStable, rescale_state_q != RescaleIdle |-> $stable(rs_scale_i.inc_scale),
              clk_i, rst_ni)
  `MSL_ASSERT_KNOWN(StrobesKnown, {start_valid_i, cmd_ready_i}, clk_i, rst_ni)

endmodule
