// Shared multiplier against the simulator's own 64-bit product, random and corner operands
`timescale 1ns / 1ps

module tb_msl_mul32;

  // Cycles from valid_i to valid_o, from doc/design/propagation.rst
  localparam int unsigned ExpectedLatency = 6;

  logic        clk;
  logic        rst_n;
  logic        valid;
  logic        a_signed;
  logic [31:0] a;
  logic [31:0] b;
  logic        product_valid;
  logic [63:0] product;

  msl_mul32 dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .valid_i   (valid),
      .a_signed_i(a_signed),
      .a_i       (a),
      .b_i       (b),
      .valid_o   (product_valid),
      .product_o (product)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  typedef struct {
    longint      due;
    logic [63:0] product;
  } expect_t;

  expect_t expected        [$];
  longint  cycle;
  int      passed;
  int      failed;
  int      issued;
  int      signed_negative;

  localparam logic [31:0] Corners[6] = '{
      32'h0000_0000,
      32'h0000_0001,
      32'h7fff_ffff,
      32'h8000_0000,
      32'hffff_ffff,
      32'h0000_ffff
  };

  function automatic logic [31:0] pick();
    unique case ($urandom_range(
        3
    ))
      0:       return Corners[$urandom_range(5)];
      1:       return $urandom() >> $urandom_range(31);
      default: return $urandom();
    endcase
  endfunction

  task automatic step();
    @(posedge clk);
    #0.2;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (product_valid) begin
        expect_t x;
        if (expected.size() == 0) begin
          $display("ERROR product with nothing outstanding at cycle %0d", cycle);
          failed++;
        end else begin
          x = expected.pop_front();
          if (x.due != cycle || product !== x.product) begin
            if (failed < 20)
              $display(
                  "ERROR cycle %0d (due %0d): product %h, expected %h",
                  cycle,
                  x.due,
                  product,
                  x.product
              );
            failed++;
          end else begin
            passed++;
          end
        end
      end else if (expected.size() != 0 && expected[0].due <= cycle) begin
        $display("ERROR no product at cycle %0d", cycle);
        failed++;
        void'(expected.pop_front());
      end
    end
  end

  initial begin
    int seed;
    int count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 200000;
    void'($urandom(seed));
    cycle           = 0;
    passed          = 0;
    failed          = 0;
    issued          = 0;
    signed_negative = 0;
    valid           = 1'b0;
    a_signed        = 1'b0;
    a               = '0;
    b               = '0;
    rst_n           = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;

    // Back to back with random gaps, operands changing while valid is low
    while (issued < count) begin
      expect_t x;
      valid    = ($urandom_range(9) != 0);
      a_signed = $urandom_range(1);
      a        = pick();
      b        = pick();
      if (valid) begin
        x.due     = cycle + ExpectedLatency;
        x.product = a_signed ? 64'($signed(a)) * {32'd0, b} : {32'd0, a} * {32'd0, b};
        expected.push_back(x);
        issued++;
        if (a_signed && a[31]) signed_negative++;
      end
      step();
    end
    valid = 1'b0;
    repeat (ExpectedLatency + 4) step();

    if (expected.size() != 0) begin
      $display("ERROR %0d products missing", expected.size());
      failed += expected.size();
    end
    if (signed_negative == 0) begin
      $display("ERROR no signed product with a negative a");
      failed++;
    end
    $display("seed %0d: %0d products, %0d signed with a negative a", seed, issued, signed_negative);
    if (failed == 0 && passed == issued) $display("PASS seed %0d", seed);
    else $display("FAIL seed %0d", seed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
