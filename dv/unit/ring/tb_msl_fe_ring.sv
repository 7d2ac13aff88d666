// Unit testbench for the front-end port, sample ring, AGC statistics and stream monitor
`timescale 1ps / 1ps

module tb_msl_fe_ring;
  import msl_pkg::*;

  localparam int unsigned MaxFePeriod = 80000;
  localparam int unsigned MinFePeriod = 31250;
  localparam int unsigned SettleFeCycles = 60;
  // Every run closes with core-only resets from handshake number 0 and from another number.
  // Number 0 follows only some releases of both resets, so we try those with the front end
  // released 0 to 7 sample clocks first, within a few extra phases.
  localparam int unsigned LastCoreResets = 2;
  localparam int unsigned ExtraPhases = 16;
  localparam int unsigned MaxReleaseGap = 7;
  localparam int unsigned PipelineWords = 2;
  localparam int unsigned FlushSlackWords = 20;

  // Run settings
  int unsigned                seed;
  int unsigned                phases;
  int unsigned                fe_period;
  int unsigned                core_period;
  int unsigned                stall_limit;

  logic                       fe_clk;
  logic                       core_clk;
  logic                       fe_rst_pin_n;
  logic                       core_rst_pin_n;
  logic                       core_rst_n;

  // Stimulus levels
  bit                         stream_on;
  int unsigned                valid_pct;
  int unsigned                mag_pct;
  int unsigned                blank_pct;
  int unsigned                blank_left;
  fe_cfg_t                    cfg;
  logic                       fe_enable;
  logic           [     15:0] agc_window;
  logic                       agc_restart;
  logic                       host_clear;

  logic           [SlotW-1:0] fe_data;
  logic                       fe_valid;
  logic                       fe_blank;

  // Unit wiring
  logic                       fe_rate_switch;
  logic                       word_valid;
  ring_word_t                 word;
  logic                       clearing;
  logic                       clear_start;
  logic           [     31:0] lost_count;
  sample_index_t              sample_index;
  block_t                     write_block;
  logic                       word_strobe;
  ring_word_t                 word_written;
  logic                       cap_req;
  ring_addr_t                 cap_addr;
  logic                       cap_gnt;
  logic                       cap_valid;
  ring_word_t                 cap_data;
  logic                       lane_req;
  ring_addr_t                 lane_addr;
  logic                       lane_gnt;
  logic                       lane_valid;
  ring_word_t                 lane_data;

  ring_read_req_t             cap_port_req;
  ring_read_rsp_t             cap_port_rsp;
  ring_read_req_t             lane_port_req;
  ring_read_rsp_t             lane_port_rsp;

  assign cap_port_req  = '{req: cap_req, addr: cap_addr};
  assign lane_port_req = '{req: lane_req, addr: lane_addr};
  assign cap_gnt       = cap_port_rsp.gnt;
  assign cap_valid     = cap_port_rsp.valid;
  assign cap_data      = cap_port_rsp.data;
  assign lane_gnt      = lane_port_rsp.gnt;
  assign lane_valid    = lane_port_rsp.valid;
  assign lane_data     = lane_port_rsp.data;
  agc_stats_t         stats;
  logic        [31:0] stats_seq;
  logic               stats_done;
  logic               stream_break;
  logic               break_strobe;

  int unsigned        passes;
  int unsigned        errors;

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR @%0t seed %0d: %s", $time, seed, message);
  endtask

  task automatic check(bit condition, string message);
    if (condition) passes++;
    else fail(message);
  endtask

  msl_sync_reset u_core_reset (
      .clk_i      (core_clk),
      .rst_ni     (core_rst_pin_n),
      .test_mode_i(1'b0),
      .rst_no     (core_rst_n)
  );

  ring_word_write_t word_write;

  assign word_valid = word_write.valid;
  assign word       = word_write.word;

  msl_fe_port u_fe (
      .fe_clk_i        (fe_clk),
      .fe_rst_ni       (fe_rst_pin_n),
      .fe_data_i       (fe_data),
      .fe_valid_i      (fe_valid),
      .fe_blank_i      (fe_blank),
      .fe_rate_switch_o(fe_rate_switch),
      .clk_i           (core_clk),
      .rst_ni          (core_rst_n),
      .test_mode_i     (1'b0),
      .clk_force_i     (1'b0),
      .cfg_i           (cfg),
      .word_o          (word_write),
      .clearing_o      (clearing),
      .clear_start_o   (clear_start),
      .lost_count_o    (lost_count),
      .rs_arm_i        ('0),
      .rs_event_o      ()
  );

  // The ring and the AGC statistics run on their own gates, open on their requests and in reset
  logic ring_clk_req;
  logic ring_clk;
  logic stats_clk_req;
  logic stats_clk;

  msl_clock_gate u_ring_gate (
      .clk_i      (core_clk),
      .en_i       (ring_clk_req || !core_rst_n),
      .test_mode_i(1'b0),
      .clk_o      (ring_clk)
  );

  msl_clock_gate u_stats_gate (
      .clk_i      (core_clk),
      .en_i       (stats_clk_req || !core_rst_n),
      .test_mode_i(1'b0),
      .clk_o      (stats_clk)
  );

  msl_sample_ring u_ring (
      .clk_i               (ring_clk),
      .rst_ni              (core_rst_n),
      .sleep_i             (1'b0),
      .awake_i             (1'b1),
      .clk_req_o           (ring_clk_req),
      .write_enable_i      (1'b1),
      .word_i              (word_write),
      .clearing_i          (clearing),
      .sample_index_o      (sample_index),
      .write_block_o       (write_block),
      .stream_start_block_o(),
      .word_strobe_o       (word_strobe),
      .word_written_o      (word_written),
      .cap_req_i           (cap_port_req),
      .cap_rsp_o           (cap_port_rsp),
      .lane_req_i          (lane_port_req),
      .lane_rsp_o          (lane_port_rsp)
  );

  agc_report_t stats_report;

  assign stats      = stats_report.stats;
  assign stats_seq  = stats_report.seq;
  assign stats_done = stats_report.done;

  msl_fe_stats u_stats (
      .clk_i        (stats_clk),
      .rst_ni       (core_rst_n),
      .word_strobe_i(word_strobe),
      .word_i       (word_written),
      .window_i     (agc_window),
      .restart_i    (agc_restart),
      .report_o     (stats_report),
      .clk_req_o    (stats_clk_req)
  );

  msl_stream_monitor u_monitor (
      .clk_i         (core_clk),
      .rst_ni        (core_rst_n),
      .test_mode_i   (1'b0),
      .clk_force_i   (1'b0),
      .clear_start_i (clear_start),
      .word_strobe_i (word_strobe),
      .fe_enable_i   (fe_enable),
      .stall_limit_i (stall_limit),
      .host_clear_i  (host_clear),
      .stream_break_o(stream_break),
      .break_o       (break_strobe)
  );

  // Reference front end
  // Accepted samples of every segment, formatted, with per-pair pin marks and magnitude
  // counts. A segment starts when the FIFO write side leaves its clear.
  logic        [SlotW-1:0] ref_slot        [$];
  bit                      ref_pin         [$];
  int unsigned             ref_mag         [$];
  int unsigned             seg_first_sample[$];
  int unsigned             seg_first_pair  [$];
  fe_cfg_t                 seg_cfg         [$];
  int unsigned             fe_segments;
  int unsigned             straddles;
  int unsigned             det_blanks;

  function automatic logic [SlotW-1:0] format_sample(logic [SlotW-1:0] pins, fe_cfg_t c,
                                                     int unsigned position);
    logic i_sign, i_mag, q_sign, q_mag, t_sign, t_mag;
    int unsigned fmt;
    {i_sign, i_mag, q_sign, q_mag} = pins;
    fmt                            = (c.format == 2'd3) ? 2 : int'(c.format);
    if (fmt == 0) i_mag = 1'b0;
    if (fmt != 2) begin
      q_sign = 1'b0;
      q_mag  = 1'b0;
    end
    if (fmt == 2 && c.iq_swap) begin
      t_sign = i_sign;
      t_mag  = i_mag;
      i_sign = q_sign;
      i_mag  = q_mag;
      q_sign = t_sign;
      q_mag  = t_mag;
    end
    if (c.spectral_inv) begin
      if (fmt == 2) q_sign = !q_sign;
      else if (position % 2 == 1) i_sign = !i_sign;
    end
    return {i_sign, i_mag, q_sign, q_mag};
  endfunction

  function automatic int unsigned seg_pairs(int unsigned s);
    int unsigned samples;
    if (s + 1 < seg_first_sample.size()) samples = seg_first_sample[s+1] - seg_first_sample[s];
    else samples = ref_slot.size() - seg_first_sample[s];
    return samples / 2;
  endfunction

  // Word k of segment s, from the pins and the blanking rule
  function automatic ring_word_t expected_word(int unsigned s, int unsigned k);
    ring_word_t w;
    fe_cfg_t    c;
    int unsigned npairs, window, threshold, sum, first_pair;
    bit det_on;
    c          = seg_cfg[s];
    npairs     = seg_pairs(s);
    window     = int'(c.blank_window_m1) + 1;
    threshold  = int'(c.blank_threshold);
    det_on     = c.blank_det && threshold != 0;
    first_pair = seg_first_pair[s];
    w          = '0;
    for (int n = 0; n < SamplesPerWord; n++) begin
      w.slot[n] = ref_slot[seg_first_sample[s]+16*k+n];
    end
    for (int p = 0; p < PairsPerWord; p++) begin
      int unsigned pair;
      bit          mark;
      pair = 8 * k + p;
      mark = ref_pin[first_pair+pair];
      if (det_on) begin
        for (int unsigned t = pair; t < pair + window && t < npairs; t++) begin
          sum = 0;
          for (int q = int'(t) - int'(window) + 1; q <= int'(t); q++) begin
            if (q >= 0) sum += ref_mag[first_pair+q];
          end
          if (sum >= threshold) begin
            if (!mark) det_blanks++;
            mark = 1'b1;
          end
        end
      end
      w.blank[p] = mark;
    end
    return w;
  endfunction

  // Sample-side bookkeeping
  typedef struct {
    bit valid;
    bit blank;
    logic [SlotW-1:0] data;
    bit reset_clear;
  } pin_sample_t;

  pin_sample_t     stage_one;
  pin_sample_t     stage_two;
  bit              fe_clearing_seen;
  bit              last_pin_blank;
  int unsigned     lost_expected;
  int unsigned     accepted_in_segment;
  int unsigned     words_refused;
  longint unsigned fe_cycles;
  // Judged samples since the front-end reset, and the number of the first one of each segment
  longint unsigned stream_taken;
  longint unsigned seg_first_stream    [$];

  always @(posedge fe_clk) begin
    bit rst_now;
    bit clear_now;
    fe_cycles++;
    rst_now   = u_fe.fe_rst_n;
    clear_now = u_fe.wr_clearing;

    if (!rst_now) begin
      lost_expected = 0;
      stream_taken  = 0;
    end
    // A segment shorter than the first word has pushed nothing, so the clear drops exactly
    // what it accepted. This happens when the write side opens for a request the read side
    // has already replaced.
    if (clear_now && !fe_clearing_seen &&
        accepted_in_segment < SamplesPerWord * (1 + PipelineWords)) begin
      lost_expected += accepted_in_segment;
    end
    if (fe_clearing_seen && !clear_now && rst_now) begin
      fe_segments++;
      seg_first_sample.push_back(ref_slot.size());
      seg_first_pair.push_back(ref_pin.size());
      seg_cfg.push_back(u_fe.cfg_fe);
      seg_first_stream.push_back(stream_taken);
      accepted_in_segment = 0;
    end
    fe_clearing_seen = clear_now || !rst_now;

    // Refused words
    // After a core reset the write side stays open but not ready until it sees the new
    // request, and a word offered then is dropped whole. Only a read side that is down may
    // cause this.
    if (rst_now && u_fe.wr_valid && !u_fe.wr_ready) begin
      check(clearing, "sample FIFO refused a word while the core side was reading");
      lost_expected += SamplesPerWord;
      words_refused++;
    end

    // The sample captured at the last edge is judged against this cycle's clearing
    if (stage_two.valid && stage_two.reset_clear && rst_now) begin
      stream_taken++;
      if (clear_now) begin
        lost_expected++;
      end else begin
        int unsigned s, position;
        logic [SlotW-1:0] formatted;
        s         = fe_segments - 1;
        position  = ref_slot.size() - seg_first_sample[s];
        formatted = format_sample(stage_two.data, seg_cfg[s], position);
        ref_slot.push_back(formatted);
        if (position % 2 == 0) begin
          ref_pin.push_back(1'b0);
          ref_mag.push_back(0);
        end
        if (seg_cfg[s].blank_pin && stage_two.blank) begin
          if (position % 16 == 0 && position != 0 && last_pin_blank) straddles++;
          ref_pin[ref_pin.size()-1] = 1'b1;
        end
        last_pin_blank = seg_cfg[s].blank_pin && stage_two.blank;
        ref_mag[ref_mag.size()-1] += int'(formatted[2]) + int'(formatted[0]);
        accepted_in_segment++;
      end
    end
    stage_two = stage_one;
    stage_two.reset_clear = rst_now;

    // Next pin values
    stage_one.valid = stream_on && (pick(1, 100) <= valid_pct);
    stage_one.data = {1'($urandom), pick(1, 100) <= mag_pct, 1'($urandom), pick(1, 100) <= mag_pct};
    if (blank_left == 0 && pick(1, 1000) <= blank_pct) blank_left = pick(1, 40);
    stage_one.blank = blank_left != 0;
    if (blank_left != 0) blank_left--;
    fe_valid <= stage_one.valid;
    fe_data  <= stage_one.data;
    fe_blank <= stage_one.blank;
  end

  // Core-side bookkeeping
  typedef struct {
    ring_addr_t addr;
    ring_word_t data;
    longint unsigned due;
  } read_t;

  read_t           to_read            [$];
  read_t           lane_pending       [$];
  read_t           cap_pending        [$];
  read_t           lane_current;
  read_t           cap_current;
  agc_stats_t      agc_expected       [$];
  agc_stats_t      agc_totals;
  int unsigned     agc_words;
  bit              agc_pending_valid;
  ring_word_t      agc_pending;
  int unsigned     agc_seq;
  int unsigned     core_segments;
  int unsigned     seg_delivered      [$];
  int              seg_source         [$];
  longint unsigned seg_words_before   [$];
  longint unsigned model_index;
  longint unsigned core_cycles;
  longint unsigned words_total;
  bit              core_clearing_seen;
  bit              expect_break;
  bit              expect_flag;
  bit              expect_clear_start;
  int unsigned     idle_cycles;
  bit              stalled;
  int unsigned     breaks;

  always @(posedge core_clk) begin
    core_cycles++;
    if (!core_rst_n) begin
      model_index = 0;
      agc_totals  = '0;
      agc_words   = 0;
      agc_seq     = 0;
      agc_expected.delete();
      lane_pending.delete();
      cap_pending.delete();
      to_read.delete();
      agc_pending_valid  = 1'b0;
      core_clearing_seen = 1'b1;
      expect_break       = 1'b0;
      expect_flag        = 1'b0;
      expect_clear_start = 1'b0;
      idle_cycles        = 0;
      stalled            = 1'b0;
      lane_req <= 1'b0;
      cap_req  <= 1'b0;
    end else begin
      bit         event_now;
      bit         agc_strobed;
      ring_word_t agc_strobed_word;
      agc_strobed      = 1'b0;
      agc_strobed_word = '0;

      // Segment starts and the time base
      // A core segment reads the newest front-end segment. Around a reset the write side can
      // open for a request that the read side then replaces, and that segment never reaches us.
      if (core_clearing_seen && !clearing) begin
        core_segments++;
        seg_delivered.push_back(0);
        seg_source.push_back(int'(fe_segments) - 1);
        seg_words_before.push_back(words_total);
        model_index = (model_index + BlockSamples - 1) / BlockSamples * BlockSamples;
      end
      check(clear_start == expect_clear_start, "clear_start_o");
      expect_clear_start = clearing && !core_clearing_seen;
      core_clearing_seen = clearing;

      if (word_strobe) begin
        int unsigned s, k;
        int         source;
        ring_word_t expected;
        read_t      entry;
        s      = core_segments - 1;
        k      = seg_delivered[s];
        source = seg_source[s];
        if (source < 0 || (k + 1 + PipelineWords) * PairsPerWord > seg_pairs(source)) begin
          fail($sformatf("word %0d of segment %0d written before its samples arrived", k, s));
        end else begin
          expected = expected_word(source, k);
          check(word_written == expected, $sformatf(
                "segment %0d word %0d: got %h expected %h", s, k, word_written, expected));
          check(sample_index == model_index, $sformatf(
                "sample index %0d expected %0d", sample_index, model_index));
          check(write_block == block_t'(model_index >> 10), "write block");
          entry.addr = ring_addr_t'(model_index >> 4);
          entry.data = expected;
          entry.due  = 0;
          to_read.push_back(entry);

          agc_strobed      = 1'b1;
          agc_strobed_word = expected;
        end
        seg_delivered[s] = k + 1;
        model_index += SamplesPerWord;
        words_total++;
      end
      // AGC reference, one cycle behind the strobe as a restart can still drop the word
      if (agc_restart) begin
        agc_totals = '0;
        agc_words  = 0;
      end else if (agc_pending_valid && agc_window != 0) begin
        for (int p = 0; p < PairsPerWord; p++) begin
          if (agc_pending.blank[p]) begin
            agc_totals.blanked += 2;
          end else begin
            for (int n = 2 * p; n < 2 * p + 2; n++) begin
              agc_totals.i_mag += 32'(agc_pending.slot[n].i_mag);
              agc_totals.q_mag += 32'(agc_pending.slot[n].q_mag);
              agc_totals.i_neg += 32'(agc_pending.slot[n].i_sign);
              agc_totals.q_neg += 32'(agc_pending.slot[n].q_sign);
            end
          end
        end
        agc_words++;
        if (agc_words == agc_window) begin
          agc_expected.push_back(agc_totals);
          agc_totals = '0;
          agc_words  = 0;
        end
      end
      agc_pending_valid = agc_strobed && agc_window != 0 && !agc_restart;
      agc_pending       = agc_strobed_word;

      // AGC results
      if (stats_done) begin
        if (agc_expected.size() == 0) begin
          fail("AGC window completed early");
        end else begin
          agc_seq++;
          check(stats == agc_expected[0], $sformatf(
                "AGC stats %p expected %p", stats, agc_expected[0]));
          check(stats_seq == agc_seq, "AGC sequence");
          void'(agc_expected.pop_front());
        end
      end

      // Stream monitor reference
      check(break_strobe == expect_break, "break_o");
      check(stream_break == expect_flag, "stream_break_o");
      event_now = clear_start;
      if (!fe_enable || stall_limit == 0 || word_strobe) begin
        idle_cycles = 0;
        stalled     = 1'b0;
      end else if (!stalled) begin
        idle_cycles++;
        if (idle_cycles == stall_limit) begin
          stalled   = 1'b1;
          event_now = 1'b1;
        end
      end
      expect_break = event_now;
      if (event_now) begin
        expect_flag = 1'b1;
        breaks++;
      end else if (host_clear) begin
        expect_flag = 1'b0;
      end

      // Read returns
      if (lane_valid) begin
        if (lane_pending.size() == 0) fail("lane data without a grant");
        else begin
          check(lane_pending[0].due == core_cycles, "lane read latency");
          check(lane_data == lane_pending[0].data, $sformatf(
                "lane read of %0d: got %h expected %h",
                lane_pending[0].addr,
                lane_data,
                lane_pending[0].data
                ));
          void'(lane_pending.pop_front());
        end
      end else if (lane_pending.size() != 0 && lane_pending[0].due <= core_cycles) begin
        fail("lane read data missing");
      end
      if (cap_valid) begin
        if (cap_pending.size() == 0) fail("capture data without a grant");
        else begin
          check(cap_pending[0].due == core_cycles, "capture read latency");
          check(cap_data == cap_pending[0].data, "capture read data");
          void'(cap_pending.pop_front());
        end
      end else if (cap_pending.size() != 0 && cap_pending[0].due <= core_cycles) begin
        fail("capture read data missing");
      end

      // Grants, then new requests
      if (cap_req && lane_req && lane_gnt) fail("lane granted over capture");
      if (word_strobe && (lane_gnt || cap_gnt)) fail("read granted in a write cycle");
      if (lane_req && lane_gnt) begin
        lane_current.due = core_cycles + RingReadLatency;
        lane_pending.push_back(lane_current);
        lane_req <= 1'b0;
      end
      if (cap_req && cap_gnt) begin
        cap_current.due = core_cycles + RingReadLatency;
        cap_pending.push_back(cap_current);
        cap_req <= 1'b0;
      end
      if (to_read.size() != 0 && pick(1, 100) <= 60) begin
        if (pick(1, 100) <= 25) begin
          if (!cap_req || cap_gnt) begin
            cap_current = to_read.pop_front();
            cap_req  <= 1'b1;
            cap_addr <= cap_current.addr;
          end
        end else if (!lane_req || lane_gnt) begin
          lane_current = to_read.pop_front();
          lane_req  <= 1'b1;
          lane_addr <= lane_current.addr;
        end
      end
    end
  end

  // Clocks
  initial begin
    fe_clk = 1'b0;
    #(pick(1, 20000));
    forever #(fe_period / 2) fe_clk = !fe_clk;
  end

  initial begin
    core_clk = 1'b0;
    #(pick(1, 20000));
    forever #(core_period / 2) core_clk = !core_clk;
  end

  task automatic fe_wait(int unsigned cycles);
    repeat (cycles) @(posedge fe_clk);
  endtask

  task automatic core_wait(int unsigned cycles);
    repeat (cycles) @(posedge core_clk);
  endtask

  task automatic pick_config();
    cfg.format          = sample_fmt_e'(pick(0, 3));
    cfg.iq_swap         = 1'($urandom);
    cfg.spectral_inv    = 1'($urandom);
    cfg.blank_pin       = pick(1, 100) <= 60;
    cfg.blank_det       = pick(1, 100) <= 60;
    cfg.blank_window_m1 = 4'(pick(0, 15));
    cfg.blank_threshold = (pick(1, 100) <= 15) ? 7'd0 : 7'(pick(1, 64));
    if (pick(1, 100) <= 50) cfg.blank_threshold = 7'(pick(1, 4 * (cfg.blank_window_m1 + 1)));
    valid_pct = (pick(1, 100) <= 40) ? 100 : pick(50, 100);
    mag_pct   = pick(5, 95);
    blank_pct = pick(0, 30);
  endtask

  task automatic wait_segment_start();
    int unsigned guard;
    guard = 0;
    while ((clearing || u_fe.wr_clearing || !core_rst_n || !u_fe.fe_rst_n) && guard < 10000) begin
      fe_wait(1);
      guard++;
    end
    if (guard >= 10000) fail("FIFO never left its clear");
  endtask

  task automatic restart_agc();
    @(posedge core_clk);
    agc_window  <= (pick(1, 100) <= 10) ? 16'd0 : 16'(pick(1, 40));
    agc_restart <= 1'b1;
    @(posedge core_clk);
    agc_restart <= 1'b0;
  endtask

  task automatic clear_flag();
    @(posedge core_clk);
    host_clear <= 1'b1;
    @(posedge core_clk);
    host_clear <= 1'b0;
  endtask

  // Stream account
  // Every judged sample since the front-end reset either reached the ring in a word or is in
  // the lost count. So the stream number of a segment's first sample, less the ring samples
  // before it and the lost count, stays the same across a core reset.
  function automatic longint stream_offset(int unsigned lost);
    int unsigned s;
    int          source;
    s      = core_segments - 1;
    source = seg_source[s];
    if (source < 0) begin
      errors++;
      $display("ERROR @%0t seed %0d: core segment %0d has no front-end segment", $time, seed, s);
      return 0;
    end
    return longint'(seg_first_stream[source]) - longint'(SamplesPerWord * seg_words_before[s]) -
        longint'(lost);
  endfunction

  // Phases
  initial begin
    int unsigned lost_before;
    int unsigned lost_after;
    int unsigned lost_expected_before;
    int unsigned ratio_milli;
    int unsigned kind;
    longint      offset;
    longint      offset_before;
    int unsigned core_resets_from_zero;
    int unsigned core_resets_from_other;
    int unsigned release_gap;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("phases=%d", phases)) phases = 12;
    void'($urandom(seed));
    fe_period   = 2 * pick(MinFePeriod / 2, MaxFePeriod / 2);
    ratio_milli = (seed % 3 == 0) ? 1500 : pick(1500, 3500);
    core_period = 2 * ((fe_period * 1000 / ratio_milli) / 2);
    stall_limit = (pick(1, 100) <= 30) ? 0 : pick(400, 3000);
    $display("seed %0d: fe period %0d ps, core period %0d ps (ratio %0d.%03d), stall limit %0d",
             seed, fe_period, core_period, fe_period / core_period,
             (fe_period * 1000 / core_period) % 1000, stall_limit);

    // Drive the reset pins high first, so the synchronizers see a real falling edge
    fe_rst_pin_n   = 1'b1;
    core_rst_pin_n = 1'b1;
    #1;
    fe_rst_pin_n     = 1'b0;
    core_rst_pin_n   = 1'b0;
    stream_on        = 1'b0;
    fe_enable        = 1'b1;
    host_clear       = 1'b0;
    agc_restart      = 1'b0;
    agc_window       = '0;
    cap_req          = 1'b0;
    lane_req         = 1'b0;
    cap_addr         = '0;
    lane_addr        = '0;
    fe_valid         = 1'b0;
    fe_data          = '0;
    fe_blank         = 1'b0;
    fe_clearing_seen = 1'b1;
    pick_config();
    blank_pct     = 20;
    cfg.blank_pin = 1'b1;
    fe_wait(5);
    stream_on = 1'b1;
    fe_wait(3);
    fork
      begin
        #(pick(1, fe_period));
        fe_rst_pin_n = 1'b1;
      end
      begin
        #(pick(1, fe_period));
        core_rst_pin_n = 1'b1;
      end
    join

    for (int phase = 0;; phase++) begin
      wait_segment_start();
      fe_wait(SettleFeCycles);
      lost_before = lost_count;
      offset      = stream_offset(lost_before);
      if (phase != 0) begin
        if (kind == 1) begin
          check(lost_before - lost_after >= lost_expected - lost_expected_before, $sformatf(
                "core reset: lost %0d -> %0d, %0d known",
                lost_after,
                lost_before,
                lost_expected - lost_expected_before
                ));
          check(offset == offset_before, $sformatf(
                "core reset: first ring sample is stream sample %0d, the lost count accounts for %0d",
                offset + longint'(SamplesPerWord * seg_words_before[core_segments-1]) +
                    longint'(lost_before),
                offset_before + longint'(SamplesPerWord * seg_words_before[core_segments-1]) +
                    longint'(lost_before)
                ));
        end else begin
          check(lost_before == lost_expected, $sformatf(
                "front-end reset: lost %0d expected %0d", lost_before, lost_expected));
        end
        if (kind == 0) check(stream_break, "front-end reset raised no stream break");
      end
      clear_flag();
      restart_agc();

      // Traffic
      fe_wait(pick(150, 500) * SamplesPerWord * 100 / valid_pct);
      if (stall_limit != 0 && pick(1, 100) <= 30) begin
        stream_on = 1'b0;
        core_wait(stall_limit + pick(50, 300));
        check(stream_break, "stall raised no stream break");
        stream_on = 1'b1;
        fe_wait(pick(50, 200) * SamplesPerWord);
        clear_flag();
        restart_agc();
        fe_wait(pick(50, 200) * SamplesPerWord);
      end
      lost_after = lost_count;
      check(lost_after == lost_before, $sformatf(
            "samples lost in steady flow: %0d -> %0d", lost_before, lost_after));
      if (phase + 1 >= phases && core_resets_from_zero != 0 && core_resets_from_other != 0) break;
      if (phase + 1 >= phases + ExtraPhases) break;

      // Reset one side, or both, in mid-traffic. Kind 3 resets both and releases the front
      // end first.
      offset_before        = offset;
      lost_expected_before = lost_expected;
      if (phase + 1 + LastCoreResets < phases) begin
        kind = pick(0, 2);
      end else if (core_resets_from_zero == 0 && u_fe.u_fifo.ack_q != '0) begin
        kind = 3;
      end else begin
        kind = 1;
      end
      if (kind == 1) begin
        if (u_fe.u_fifo.ack_q == '0) core_resets_from_zero++;
        else core_resets_from_other++;
      end
      #(pick(1, fe_period));
      if (kind != 1) fe_rst_pin_n = 1'b0;
      if (kind != 0) core_rst_pin_n = 1'b0;
      fe_wait(4);
      pick_config();
      if (kind != 1) fe_wait(pick(1, 30));
      else core_wait(pick(1, 30));
      #(pick(1, fe_period));
      fe_rst_pin_n = 1'b1;
      if (kind == 3) begin
        fe_wait(release_gap);
        release_gap = (release_gap + 1) % (MaxReleaseGap + 1);
      end
      core_rst_pin_n = 1'b1;
    end

    // Drain the reads
    stream_on = 1'b0;
    core_wait(2000);
    check(to_read.size() == 0 && lane_pending.size() == 0 && cap_pending.size() == 0,
          "reads left over");
    check(words_total > 1000, "too few words");
    check(straddles > 0, "no blanking pulse straddled a word boundary");
    check(fe_rate_switch == 1'b0, "rate switch");
    check(core_resets_from_zero != 0 && core_resets_from_other != 0, $sformatf(
          "core resets from handshake number 0: %0d, from another: %0d",
          core_resets_from_zero,
          core_resets_from_other
          ));
    $display("seed %0d: %0d words, %0d segments, %0d straddles, %0d detector pairs, %0d breaks",
             seed, words_total, core_segments, straddles, det_blanks, breaks);
    $display("seed %0d: %0d words refused by the FIFO", seed, words_refused);
    $display("seed %0d: %0d core resets from handshake number 0, %0d from another", seed,
             core_resets_from_zero, core_resets_from_other);
    $display("%0d passed, %0d failed", passes, errors);
    if (errors == 0) $display("PASS seed %0d", seed);
    $finish;
  end

endmodule
