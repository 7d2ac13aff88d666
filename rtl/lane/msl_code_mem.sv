// Code memory, shared between the code generator and the host window
`include "msl_assert.svh"

module msl_code_mem
  import msl_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    mem_sleep_i,
    // code generator reads
    input  logic                    rd_req_i,
    input  logic [CodeMemAddrW-1:0] rd_addr_i,
    output logic [CodeMemWordW-1:0] rd_data_o,
    // host window
    input  logic                    cm_req_i,
    input  logic                    cm_we_i,
    input  logic [CodeMemAddrW-1:0] cm_addr_i,
    input  logic [CodeMemWordW-1:0] cm_wdata_i,
    output logic                    cm_ack_o,
    output logic [CodeMemWordW-1:0] cm_rdata_o
);

  logic                    host_take;
  logic                    host_pending_q;
  logic                    ce;
  logic                    we;
  logic [CodeMemAddrW-1:0] addr;
  logic [CodeMemWordW-1:0] rdata;

  // Arbitration
  // The generator wins, so a host access can wait a cycle. A request is not taken
  // again in its own acknowledge cycle because the host drops it only after the ack.
  assign host_take = cm_req_i && !rd_req_i && !host_pending_q && !cm_ack_o;
  assign ce        = rd_req_i || host_take;
  assign we        = host_take && cm_we_i;
  assign addr      = rd_req_i ? rd_addr_i : cm_addr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_pending_q <= 1'b0;
      cm_ack_o       <= 1'b0;
    end else begin
      host_pending_q <= host_take;
      cm_ack_o       <= host_pending_q;
    end
  end

  msl_ram_1p #(
      .DEPTH(CodeMemWords),
      .WIDTH(CodeMemWordW),
      .MACRO("fakeram_256x64")
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sleep_i(mem_sleep_i),
      .ce_i   (ce),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(cm_wdata_i),
      .rdata_o(rdata)
  );

  // Host read data are held until the ack
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cm_rdata_o <= '0;
    end else if (host_pending_q) begin
      cm_rdata_o <= rdata;
    end
  end

  assign rd_data_o = rdata;

  `MSL_ASSERT(AckIsStrobe, cm_ack_o |=> !cm_ack_o, clk_i, rst_ni)
  `MSL_ASSERT(AckFollowsTake, host_take |=> ##1 cm_ack_o, clk_i, rst_ni)

endmodule
