// Loop state of every channel in two full copies
//
// Each macro holds a full copy and a flop per channel names the current one. The read at grant
// goes to the current copy and the write-back to the other macro when both meet, so neither ever
// waits. A start writes the cleared state in the next cycle in which a macro is free.
`include "msl_assert.svh"

module msl_loop_state
  import msl_pkg::*;
  import msl_loop_pkg::*;
#(
    // The formal proof narrows the channel count, so the package constant is shadowed here
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned NumChannels = msl_pkg::NumChannels,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned IndexW      = $clog2(NumChannels)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     mem_sleep_i,
    input  logic                     read_i,
    input  logic        [IndexW-1:0] read_index_i,
    output loop_state_t              read_state_o,
    input  logic                     write_i,
    input  logic        [IndexW-1:0] write_index_i,
    input  loop_state_t              write_state_i,
    input  logic                     init_i,
    input  logic        [IndexW-1:0] init_index_i,
    input  logic signed [ FreqW-1:0] init_doppler_i,
    output logic                     init_pending_o,
    output logic        [IndexW-1:0] init_index_o
);

  localparam int unsigned NumCopies = 2;

  typedef logic [IndexW-1:0] index_t;

  logic        [NumChannels-1:0]             copy_q;
  logic                                      read_copy_q;
  logic        [  NumCopies-1:0]             state_ce;
  logic        [  NumCopies-1:0]             state_we;
  index_t      [  NumCopies-1:0]             state_addr;
  logic        [  NumCopies-1:0][StateW-1:0] state_wdata;
  logic        [  NumCopies-1:0][StateW-1:0] state_rdata;
  logic                                      read_copy;
  logic                                      write_copy;
  logic                                      init_pending_q;
  index_t                                    init_index_q;
  logic signed [      FreqW-1:0]             init_doppler_q;
  logic        [  NumCopies-1:0]             init_free;
  logic                                      init_done;
  logic                                      init_copy;
  loop_state_t                               init_state;

  assign read_copy  = copy_q[read_index_i];
  assign write_copy = read_i ? !read_copy : !copy_q[write_index_i];

  always_comb begin
    init_state         = '0;
    init_state.doppler = init_doppler_q;
    for (int m = 0; m < NumCopies; m++) begin
      init_free[m] = !(read_i && (read_copy == m[0])) && !(write_i && (write_copy == m[0]));
    end
  end

  assign init_done = init_pending_q && (|init_free);
  assign init_copy = !init_free[0];

  // Macro ports
  always_comb begin
    for (int m = 0; m < NumCopies; m++) begin
      state_ce[m]    = 1'b0;
      state_we[m]    = 1'b0;
      state_addr[m]  = read_index_i;
      state_wdata[m] = write_state_i;
      if (read_i && (read_copy == m[0])) begin
        state_ce[m] = 1'b1;
      end else if (write_i && (write_copy == m[0])) begin
        state_ce[m]   = 1'b1;
        state_we[m]   = 1'b1;
        state_addr[m] = write_index_i;
      end else if (init_done && (init_copy == m[0])) begin
        state_ce[m]    = 1'b1;
        state_we[m]    = 1'b1;
        state_addr[m]  = init_index_q;
        state_wdata[m] = init_state;
      end
    end
  end

`ifndef FORMAL
  for (genvar m = 0; m < NumCopies; m++) begin : gen_state_ram
    msl_ram_1p #(
        .DEPTH(NumChannels),
        .WIDTH(StateW),
        .MACRO("fakeram7_64x256")
    ) u_state (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .sleep_i(mem_sleep_i),
        .ce_i   (state_ce[m]),
        .we_i   (state_we[m]),
        .addr_i (state_addr[m]),
        .wdata_i(state_wdata[m]),
        .rdata_o(state_rdata[m])
    );
  end
`else
  // The proof checks which macro each access goes to, never the stored state
  assign state_rdata = '0;
`endif

  assign read_state_o = state_rdata[read_copy_q];

  // Current copies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q      <= '0;
      read_copy_q <= 1'b0;
    end else begin
      if (read_i) begin
        read_copy_q <= read_copy;
      end
      for (int c = 0; c < NumChannels; c++) begin
        if (write_i && (write_index_i == index_t'(c))) begin
          copy_q[c] <= write_copy;
        end else if (init_done && (init_index_q == index_t'(c))) begin
          copy_q[c] <= init_copy;
        end
      end
    end
  end

  // Cleared state of a start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_pending_q <= 1'b0;
      init_index_q   <= '0;
      init_doppler_q <= '0;
    end else if (init_i) begin
      init_pending_q <= 1'b1;
      init_index_q   <= init_index_i;
      init_doppler_q <= init_doppler_i;
    end else if (init_done) begin
      init_pending_q <= 1'b0;
    end
  end

  assign init_pending_o = init_pending_q;
  assign init_index_o   = init_index_q;

  `MSL_ASSERT(ReadWriteApart, !(read_i && write_i && read_copy == write_copy), clk_i, rst_ni)
  `MSL_ASSERT(InitWhileFree, !(init_i && init_pending_q), clk_i, rst_ni)

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      for (int m = 0; m < NumCopies; m++) begin
        assert (!(read_i && write_i && read_copy == m[0] && write_copy == m[0]));
      end
    end
  end
`endif

endmodule
