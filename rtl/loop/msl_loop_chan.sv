// Channel RAM of the loop engine: armed open-loop updates, loop flags and bit-sync reports
//
// Each channel has one word in a 64 x 256 RAM. The data stage and the loop stage read the word of
// their record into a view register, which then takes every later write to that channel. Writes
// wait in a small queue per field and reach the RAM by read-modify-write in cycles that no view
// read needs, and a view read takes any queued value of its channel ahead of the RAM data.
`include "msl_assert.svh"

module msl_loop_chan
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    // The formal proof narrows the channel count, so the package constant is shadowed here
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned NumChannels = msl_pkg::NumChannels,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned IndexW      = $clog2(NumChannels)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       mem_sleep_i,
    input  logic                       update_write_i,
    input  logic          [IndexW-1:0] update_index_i,
    input  armed_update_t              update_i,
    input  logic                       sync_write_i,
    input  logic          [IndexW-1:0] sync_index_i,
    input  sync_report_t               sync_i,
    input  logic                       flags_write_i,
    input  logic          [IndexW-1:0] flags_index_i,
    input  loop_flags_t                flags_i,
    input  logic                       init_write_i,
    input  logic          [IndexW-1:0] init_index_i,
    input  logic                       read_valid_i,
    input  logic          [IndexW-1:0] read_index_i,
    output loop_flags_t                data_flags_o,
    output sync_report_t               data_sync_o,
    input  logic                       late_valid_i,
    input  logic          [IndexW-1:0] late_index_i,
    output armed_update_t              late_update_o,
    output sync_report_t               late_sync_o,
    output logic                       busy_o
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned WordW = $bits(chan_word_t);
  localparam int unsigned UpdateW = $bits(armed_update_t);
  localparam int unsigned FlagsW = $bits(loop_flags_t);
  localparam int unsigned SyncW = $bits(sync_report_t);
  localparam int unsigned WakeW = $clog2(MemWakeCycles + 1);
  localparam loop_flags_t FlagsStart = '{mode: LoopFll, default: '0};

  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    logic update;
    logic flags;
    logic sync;
  } field_hits_t;

  typedef enum logic [1:0] {
    RmwIdle,
    RmwData,
    RmwHold
  } rmw_state_e;

  // Port owners
  logic   data_read;
  logic   data_done_q;
  logic   late_read;
  logic   late_defer_q;
  index_t late_defer_index_q;
  index_t late_read_index;
  logic   view_read;
  index_t view_index;
  logic   rmw_read;
  logic   rmw_write;
  logic   ram_ready;

  // The data-stage read goes in the first cycle of the mailbox read request and the loop-stage
  // read two cycles before the record leaves the datapath. Both are at least a slot apart, so
  // when they meet the loop-stage read moves one cycle later.
  assign data_read       = read_valid_i && !data_done_q;
  assign late_read       = (late_valid_i && !data_read) || late_defer_q;
  assign late_read_index = late_defer_q ? late_defer_index_q : late_index_i;
  assign view_read       = data_read || late_read;
  assign view_index      = data_read ? read_index_i : late_read_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_done_q        <= 1'b0;
      late_defer_q       <= 1'b0;
      late_defer_index_q <= '0;
    end else begin
      data_done_q  <= read_valid_i;
      late_defer_q <= late_valid_i && data_read;
      if (late_valid_i) begin
        late_defer_index_q <= late_index_i;
      end
    end
  end

  // Field queues
  logic          head_valid_update;
  index_t        head_index_update;
  armed_update_t head_update;
  logic          find_hit_update;
  armed_update_t find_update;
  logic          pop_update;
  logic          head_valid_sync;
  index_t        head_index_sync;
  sync_report_t  head_sync;
  logic          find_hit_sync;
  sync_report_t  find_sync;
  logic          pop_sync;
  logic          head_valid_flags;
  index_t        head_index_flags;
  loop_flags_t   head_flags;
  logic          find_hit_flags;
  loop_flags_t   find_flags;
  logic          pop_flags;
  logic          flags_push;

  // A start's flags win over a loop-stage write to the same channel in the same cycle
  assign flags_push = flags_write_i && !(init_write_i && (init_index_i == flags_index_i));

  msl_loop_chan_queue #(
      .Depth (QueueDepth),
      .ValueW(UpdateW),
      .IndexW(IndexW)
  ) u_update_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (update_write_i),
      .push_index_i(update_index_i),
      .push_value_i(update_i),
      .pop_i       (pop_update),
      .head_valid_o(head_valid_update),
      .head_index_o(head_index_update),
      .head_value_o(head_update),
      .find_index_i(view_index),
      .find_hit_o  (find_hit_update),
      .find_value_o(find_update)
  );

  msl_loop_chan_queue #(
      .Depth (QueueDepth),
      .ValueW(SyncW),
      .IndexW(IndexW)
  ) u_sync_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (sync_write_i),
      .push_index_i(sync_index_i),
      .push_value_i(sync_i),
      .pop_i       (pop_sync),
      .head_valid_o(head_valid_sync),
      .head_index_o(head_index_sync),
      .head_value_o(head_sync),
      .find_index_i(view_index),
      .find_hit_o  (find_hit_sync),
      .find_value_o(find_sync)
  );

  msl_loop_chan_queue #(
      .Depth (QueueDepth),
      .ValueW(FlagsW),
      .IndexW(IndexW)
  ) u_flags_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (flags_push),
      .push_index_i(flags_index_i),
      .push_value_i(flags_i),
      .pop_i       (pop_flags),
      .head_valid_o(head_valid_flags),
      .head_index_o(head_index_flags),
      .head_value_o(head_flags),
      .find_index_i(view_index),
      .find_hit_o  (find_hit_flags),
      .find_value_o(find_flags)
  );

  // Start flags
  // A start's flags wait in their own register and go into the RAM only once the flags queue is
  // empty, so an older loop-stage write of the same channel never lands after them.
  logic   init_pending_q;
  index_t init_index_q;
  logic   init_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_pending_q <= 1'b0;
      init_index_q   <= '0;
    end else if (init_write_i) begin
      init_pending_q <= 1'b1;
      init_index_q   <= init_index_i;
    end else if (init_take) begin
      init_pending_q <= 1'b0;
    end
  end

  // Read-modify-write
  rmw_state_e                rmw_state_q;
  chan_field_e               rmw_field_q;
  index_t                    rmw_index_q;
  logic        [UpdateW-1:0] rmw_value_q;
  chan_word_t                rmw_word_q;
  chan_field_e               next_field;
  index_t                    next_index;
  logic        [UpdateW-1:0] next_value;
  logic                      rmw_waiting;
  chan_word_t                ram_word;
  chan_word_t                rmw_word;

  always_comb begin
    next_field = FieldNone;
    next_index = head_index_update;
    next_value = head_update;
    if (head_valid_flags) begin
      next_field = FieldFlags;
      next_index = head_index_flags;
      next_value = UpdateW'(head_flags);
    end else if (init_pending_q) begin
      next_field = FieldFlags;
      next_index = init_index_q;
      next_value = UpdateW'(FlagsStart);
    end else if (head_valid_sync) begin
      next_field = FieldSync;
      next_index = head_index_sync;
      next_value = UpdateW'(head_sync);
    end else if (head_valid_update) begin
      next_field = FieldUpdate;
    end
  end

  assign rmw_waiting = (rmw_state_q == RmwData) || (rmw_state_q == RmwHold);
  assign rmw_read    = (rmw_state_q == RmwIdle) && (next_field != FieldNone) && !view_read
      && ram_ready;
  assign rmw_write = rmw_waiting && !view_read;
  assign pop_flags = rmw_read && head_valid_flags;
  assign init_take = rmw_read && !head_valid_flags && init_pending_q;
  assign pop_sync = rmw_read && !head_valid_flags && !init_pending_q && head_valid_sync;
  assign pop_update = rmw_read && (next_field == FieldUpdate);

  always_comb begin
    rmw_word = ram_word;
    unique case (rmw_field_q)
      FieldUpdate: rmw_word.update = armed_update_t'(rmw_value_q);
      FieldFlags:  rmw_word.flags = loop_flags_t'(rmw_value_q[FlagsW-1:0]);
      FieldSync:   rmw_word.sync = sync_report_t'(rmw_value_q[SyncW-1:0]);
      default:     rmw_word = ram_word;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_state_q <= RmwIdle;
      rmw_field_q <= FieldNone;
      rmw_index_q <= '0;
    end else begin
      unique case (rmw_state_q)
        RmwIdle: begin
          if (rmw_read) begin
            rmw_state_q <= RmwData;
            rmw_field_q <= next_field;
            rmw_index_q <= next_index;
          end
        end
        RmwData: rmw_state_q <= rmw_write ? RmwIdle : RmwHold;
        RmwHold: begin
          if (rmw_write) begin
            rmw_state_q <= RmwIdle;
          end
        end
        default: rmw_state_q <= RmwIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (rmw_read) begin
      rmw_value_q <= next_value;
    end
    if (rmw_state_q == RmwData) begin
      rmw_word_q <= rmw_word;
    end
  end

  // Sleep
  // The RAM belongs to the tracking sleep group, but the host can arm an open-loop update while
  // the group sleeps. We keep the RAM awake while a write waits and give it the wake time of the
  // wrapper before the first access.
  logic             pending;
  logic             ram_sleep;
  logic [WakeW-1:0] wake_q;

  assign pending = head_valid_update || head_valid_sync || head_valid_flags || init_pending_q
      || (rmw_state_q != RmwIdle);
  assign ram_sleep = mem_sleep_i && !pending;
  assign ram_ready = !ram_sleep && (wake_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q <= '0;
    end else if (ram_sleep) begin
      wake_q <= WakeW'(MemWakeCycles);
    end else if (wake_q != '0) begin
      wake_q <= wake_q - 1'b1;
    end
  end

  // RAM
  logic   ram_ce;
  index_t ram_addr;

  assign ram_ce   = view_read || rmw_read || rmw_write;
  assign ram_addr = view_read ? view_index : rmw_read ? next_index : rmw_index_q;

`ifndef FORMAL
  logic [WordW-1:0] ram_rdata;

  msl_ram_1p #(
      .DEPTH(NumChannels),
      .WIDTH(WordW),
      .MACRO("fakeram7_64x256")
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(ram_sleep),
      .ce_i   (ram_ce),
      .we_i   (rmw_write),
      .addr_i (ram_addr),
      .wdata_i((rmw_state_q == RmwData) ? rmw_word : rmw_word_q),
      .rdata_o(ram_rdata)
  );

  assign ram_word = chan_word_t'(ram_rdata);
`else
  // The proof checks the port sequencing, never the stored fields
  assign ram_word = '0;
`endif

  // Values written after the RAM data, newest last
  chan_word_t  forward;
  field_hits_t forward_hits;
  chan_word_t  forward_q;
  field_hits_t forward_hits_q;

  always_comb begin
    forward      = '0;
    forward_hits = '0;
    if (rmw_waiting && (rmw_index_q == view_index)) begin
      unique case (rmw_field_q)
        FieldUpdate: begin
          forward.update      = armed_update_t'(rmw_value_q);
          forward_hits.update = 1'b1;
        end
        FieldFlags: begin
          forward.flags      = loop_flags_t'(rmw_value_q[FlagsW-1:0]);
          forward_hits.flags = 1'b1;
        end
        FieldSync: begin
          forward.sync      = sync_report_t'(rmw_value_q[SyncW-1:0]);
          forward_hits.sync = 1'b1;
        end
        default: ;
      endcase
    end
    if (find_hit_update) begin
      forward.update      = find_update;
      forward_hits.update = 1'b1;
    end
    if (find_hit_sync) begin
      forward.sync      = find_sync;
      forward_hits.sync = 1'b1;
    end
    if (find_hit_flags) begin
      forward.flags      = find_flags;
      forward_hits.flags = 1'b1;
    end
    if (init_pending_q && (init_index_q == view_index)) begin
      forward.flags      = FlagsStart;
      forward_hits.flags = 1'b1;
    end
    if (update_write_i && (update_index_i == view_index)) begin
      forward.update      = update_i;
      forward_hits.update = 1'b1;
    end
    if (sync_write_i && (sync_index_i == view_index)) begin
      forward.sync      = sync_i;
      forward_hits.sync = 1'b1;
    end
    if (init_write_i && (init_index_i == view_index)) begin
      forward.flags      = FlagsStart;
      forward_hits.flags = 1'b1;
    end else if (flags_write_i && (flags_index_i == view_index)) begin
      forward.flags      = flags_i;
      forward_hits.flags = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (view_read) begin
      forward_q      <= forward;
      forward_hits_q <= forward_hits;
    end
  end

  chan_word_t read_word;

  always_comb begin
    read_word        = ram_word;
    read_word.update = forward_hits_q.update ? forward_q.update : ram_word.update;
    read_word.flags  = forward_hits_q.flags ? forward_q.flags : ram_word.flags;
    read_word.sync   = forward_hits_q.sync ? forward_q.sync : ram_word.sync;
  end

  // Views
  // A view shows the read word in the cycle after its read and then its own register, which
  // takes each write to its channel from the cycle after the read on.
  logic          data_fresh_q;
  index_t        data_index_q;
  loop_flags_t   data_flags_q;
  sync_report_t  data_sync_q;
  loop_flags_t   data_flags;
  sync_report_t  data_sync;
  logic          late_fresh_q;
  index_t        late_index_q;
  armed_update_t late_update_q;
  sync_report_t  late_sync_q;
  armed_update_t late_update;
  sync_report_t  late_sync;

  assign data_flags  = data_fresh_q ? read_word.flags : data_flags_q;
  assign data_sync   = data_fresh_q ? read_word.sync : data_sync_q;
  assign late_update = late_fresh_q ? read_word.update : late_update_q;
  assign late_sync   = late_fresh_q ? read_word.sync : late_sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_fresh_q <= 1'b0;
      data_index_q <= '0;
      late_fresh_q <= 1'b0;
      late_index_q <= '0;
    end else begin
      data_fresh_q <= data_read;
      late_fresh_q <= late_read && !data_read;
      if (data_read) begin
        data_index_q <= read_index_i;
      end
      if (late_read && !data_read) begin
        late_index_q <= late_read_index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    data_flags_q <= data_flags;
    if (init_write_i && (init_index_i == data_index_q)) begin
      data_flags_q <= FlagsStart;
    end else if (flags_write_i && (flags_index_i == data_index_q)) begin
      data_flags_q <= flags_i;
    end
    data_sync_q <= data_sync;
    if (sync_write_i && (sync_index_i == data_index_q)) begin
      data_sync_q <= sync_i;
    end
    late_update_q <= late_update;
    if (update_write_i && (update_index_i == late_index_q)) begin
      late_update_q <= update_i;
    end
    late_sync_q <= late_sync;
    if (sync_write_i && (sync_index_i == late_index_q)) begin
      late_sync_q <= sync_i;
    end
  end

  assign data_flags_o  = data_flags;
  assign data_sync_o   = data_sync;
  assign late_update_o = late_update;
  assign late_sync_o   = late_sync;
  assign busy_o        = pending;

  `MSL_ASSERT(ViewReadsApart, !(late_defer_q && data_read), clk_i, rst_ni)
  `MSL_ASSERT(ViewReadAwake, view_read |-> !mem_sleep_i && ram_ready, clk_i, rst_ni)
  `MSL_ASSERT(InitWhileFree, init_write_i |-> !init_pending_q, clk_i, rst_ni)
  `MSL_ASSERT(InitFlagsNewest, flags_push |-> !(init_pending_q && (init_index_q == flags_index_i)),
              clk_i, rst_ni)

endmodule
