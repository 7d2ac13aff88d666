// Data-extraction state word, register fields and remainder helpers
package msl_data_pkg;

  import msl_pkg::*;

  localparam int unsigned StateRamW = 256;
  localparam int unsigned PositionW = 5;
  localparam int unsigned NumBins = BitEpochs;
  localparam int unsigned BinW = 8;
  localparam int unsigned SumW = 25;
  localparam int unsigned MagW = SumW - 1;
  localparam int unsigned RunW = 6;
  localparam int unsigned ShiftW = 32;
  localparam int unsigned BitNumW = 9;
  localparam int unsigned TowW = 17;
  localparam int unsigned BufferBits = 64;
  localparam int unsigned BufferCountW = 7;
  localparam int unsigned DistanceW = EpochCountW;
  localparam int unsigned QuotientW = 9;
  localparam int unsigned ChanDataW = 8;

  localparam logic [TowW-1:0] TowLast = TowW'(100_799);
  localparam logic [BitNumW-1:0] SubframeBits = BitNumW'(300);
  localparam logic [DistanceW-1:0] GapLimit = DistanceW'(6_000);
  localparam logic [7:0] Preamble = 8'h8B;
  localparam logic [RunW-1:0] RunMax = '1;

  // Bit numbers of the frame checks
  localparam logic [BitNumW-1:0] PreambleEnd = BitNumW'(7);
  localparam logic [BitNumW-1:0] TowEnd = BitNumW'(46);
  localparam logic [BitNumW-1:0] SecondPreambleEnd = BitNumW'(307);
  localparam logic [BitNumW-1:0] SecondTowEnd = BitNumW'(346);
  localparam logic [RunW-1:0] PreambleRun = RunW'(8);
  localparam logic [RunW-1:0] TowRun = RunW'(18);
  localparam logic [BitNumW-1:0] TlmEnd = BitNumW'(29);
  localparam logic [BitNumW-1:0] HowEnd = BitNumW'(59);
  localparam logic [RunW-1:0] ParityRun = RunW'(32);

  typedef enum logic [1:0] {
    FrameSearch = 2'd0,
    FrameCandidate = 2'd1,
    FrameSynced = 2'd2
  } frame_e;

  typedef logic [BinW-1:0] bin_t;
  typedef bin_t [NumBins-1:0] histogram_t;

  // Fields kept after bit sync, in the bits the histogram uses before it
  typedef struct packed {
    logic [EpochCountW-1:0] buffer_epoch;
    logic [BufferCountW-1:0] buffer_count;
    logic [BufferBits-1:0] buffer;
    logic [TowW-1:0] tow;
    logic [BitNumW-1:0] bit_num;
    logic polarity;
    frame_e frame;
    logic [ShiftW-1:0] shift;
    logic [RunW-1:0] run;
    logic signed [SumW-1:0] sum;
  } bits_t;

  localparam int unsigned BodyW = $bits(bits_t);
  localparam int unsigned HistogramW = $bits(histogram_t);

  typedef struct packed {
    logic [BodyW-1:0] body;
    logic bit_sync;
    logic lock;
    logic sign;
    logic [PositionW-1:0] position;
    logic [EpochCountW-1:0] epoch;
    gen_t gen;
  } state_t;

  localparam int unsigned StateW = $bits(state_t);

  // Register offsets within 0x0600-0x06FF
  localparam logic [7:0] RegCtrl = 8'h00;
  localparam logic [7:0] RegBitSync = 8'h04;
  localparam logic [7:0] RegMon = 8'h08;
  localparam logic [7:0] RegNavCount = 8'h0C;
  localparam logic [AxilDataW-1:0] BitSyncReset = 32'h0000_0810;

  typedef struct packed {
    logic enable;
    chan_t mon_chan;
    logic [BinW-1:0] count;
    logic [BinW-1:0] margin;
  } data_cfg_t;

  function automatic logic [BodyW-1:0] histogram_body(histogram_t histogram);
    return BodyW'(histogram);
  endfunction

  // Remainders by 20. Since 16 is 1 modulo 5, the hex digits of a number sum to the same
  // remainder modulo 5, and the remainders modulo 4 and 5 combine as (5a + 16b) mod 20.
  function automatic logic [5:0] digit_sum(logic [16:0] value);
    return 6'(value[3:0]) + 6'(value[7:4]) + 6'(value[11:8]) + 6'(value[15:12]) + 6'(value[16]);
  endfunction

  function automatic logic [2:0] mod5(logic [5:0] value);
    logic [5:0] rest;
    rest = value;
    if (rest >= 6'd40) begin
      rest = rest - 6'd40;
    end
    if (rest >= 6'd20) begin
      rest = rest - 6'd20;
    end
    if (rest >= 6'd10) begin
      rest = rest - 6'd10;
    end
    if (rest >= 6'd5) begin
      rest = rest - 6'd5;
    end
    return rest[2:0];
  endfunction

  function automatic logic [PositionW-1:0] mod20(logic [5:0] sum, logic [1:0] low);
    logic [6:0] value;
    value = 7'(low) * 7'd5 + 7'(mod5(sum)) * 7'd16;
    if (value >= 7'd40) begin
      value = value - 7'd40;
    end
    if (value >= 7'd20) begin
      value = value - 7'd20;
    end
    return value[PositionW-1:0];
  endfunction

  function automatic logic [PositionW-1:0] sub_mod20(logic [PositionW-1:0] a,
                                                     logic [PositionW-1:0] b);
    logic [PositionW:0] diff;
    diff = {1'b0, a} - {1'b0, b};
    if (diff[PositionW]) begin
      diff = diff + (PositionW + 1)'(BitEpochs);
    end
    return diff[PositionW-1:0];
  endfunction

  function automatic logic [TowW-1:0] tow_next(logic [TowW-1:0] tow);
    return (tow == TowLast) ? '0 : tow + 1'b1;
  endfunction

  function automatic logic [TowW-1:0] tow_decode(logic [ShiftW-1:0] shift);
    return shift[TowW-1:0] ^ {TowW{shift[TowW]}};
  endfunction

  // Parity of the word that ends in shift[0], with the last two bits of the word before above it.
  // Data bit d_i is bit i-1 of the masks.
  localparam int unsigned WordBits = 30;
  localparam int unsigned DataBits = 24;
  localparam int unsigned ParityBits = 6;
  localparam logic [ParityBits-1:0][DataBits-1:0] ParityMask = {
    24'hE457B4, 24'hB3E375, 24'h59F1BA, 24'h2CF8DD, 24'h967C6E, 24'h4B3E37
  };
  // Parity bits D25, D27 and D30 start from D29* of the word before, the others from D30*
  localparam logic [ParityBits-1:0] ParityFromD29 = 6'b100101;

  function automatic logic parity_ok(logic [ShiftW-1:0] shift);
    logic [DataBits-1:0] data;
    logic                ok;
    for (int i = 1; i <= DataBits; i++) begin
      data[i-1] = shift[WordBits-i] ^ shift[WordBits];
    end
    ok = 1'b1;
    for (int p = 0; p < ParityBits; p++) begin
      if (shift[ParityBits-1-p] != ((ParityFromD29[p] ? shift[WordBits+1] : shift[WordBits])
          ^ (^(data & ParityMask[p])))) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Navigation-bit record image, beat 7 first so that beat 0 lands in bits 63:0
  typedef struct packed {
    logic [5*RecordBeatW-1:0] reserved_7_3;
    // beat 2
    logic [46:0]              reserved_2_63_17;
    logic [TowW-1:0]          tow;
    // beat 1
    logic [BufferBits-1:0]    bits;
    // beat 0
    logic [15:0]              reserved_0_63_48;
    logic [EpochCountW-1:0]   epoch;
    logic                     reserved_0_31;
    logic [BufferCountW-1:0]  count;
    logic [2:0]               reserved_0_23_21;
    logic                     inverted;
    logic                     frame_sync;
    logic                     bit_sync;
    gen_t                     gen;
    logic [1:0]               reserved_0_15_14;
    chan_t                    chan;
    record_type_e             rec_type;
  } nav_record_t;

  // Beats 6 and 7 of the measurement record
  function automatic meas_data_beats_t status_beats(data_status_t status);
    meas_data_beats_t beats;
    beats            = '0;
    beats.bit_count  = status.bit_count;
    beats.bit_epoch  = status.bit_epoch;
    beats.bit_sync   = status.bit_sync;
    beats.frame_sync = status.frame_sync;
    beats.inverted   = status.inverted;
    beats.tow        = status.tow;
    return beats;
  endfunction

endpackage
