// Code-memory port shared by the host window and the acquisition code fill
//
// Both requesters hold their request until the acknowledge strobe, and the lane's code memory
// sees one of them at a time. A free port goes to acquisition first. The owner is released at
// the acknowledge, so the request seen in that cycle is never forwarded twice. The owner sits
// behind its own clock gate, open while a request or an acknowledge is present.
`include "msl_assert.svh"

module msl_acq_cm_arb
  import msl_pkg::*;
  import msl_acq_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       test_mode_i,
    input  logic                       clk_force_i,
    // host window
    input  cm_req_t                    host_req_i,
    output logic                       host_ack_o,
    // acquisition reads
    input  logic                       acq_req_i,
    input  logic    [CodeMemAddrW-1:0] acq_addr_i,
    output logic                       acq_ack_o,
    // code memory
    output cm_req_t                    cm_req_o,
    input  logic                       cm_ack_i
);

  // Clock gate
  // A held owner always has its request up, so the owner can only change while the gate is open.
  logic gated_clk;
  logic clk_en;

  assign clk_en = host_req_i.req || acq_req_i || cm_ack_i || clk_force_i || !rst_ni;

  msl_clock_gate u_clock_gate (
      .clk_i      (clk_i),
      .en_i       (clk_en),
      .test_mode_i(test_mode_i),
      .clk_o      (gated_clk)
  );

  code_mem_owner_e owner_q;

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= OwnerNone;
    end else if (cm_ack_i) begin
      owner_q <= OwnerNone;
    end else if (owner_q == OwnerNone) begin
      if (acq_req_i) begin
        owner_q <= OwnerAcq;
      end else if (host_req_i.req) begin
        owner_q <= OwnerHost;
      end
    end
  end

  assign cm_req_o.req = ((owner_q == OwnerAcq) && acq_req_i) || ((owner_q == OwnerHost) && host_req_i.req);
  assign cm_req_o.we = (owner_q == OwnerHost) && host_req_i.we;
  assign cm_req_o.addr = (owner_q == OwnerHost) ? host_req_i.addr : acq_addr_i;
  assign cm_req_o.wdata = host_req_i.wdata;
  assign acq_ack_o = cm_ack_i && (owner_q == OwnerAcq);
  assign host_ack_o = cm_ack_i && (owner_q == OwnerHost);

  `MSL_ASSERT(OwnerStillWhenGated, !clk_en |=> $stable(owner_q), clk_i, rst_ni)
  `MSL_ASSERT(AckHasOwner, cm_ack_i |-> owner_q != OwnerNone, clk_i, rst_ni)
  `MSL_ASSERT(OwnerKeepsRequest, (owner_q == OwnerAcq) |-> acq_req_i, clk_i, rst_ni)
  `MSL_ASSERT(HostKeepsRequest, (owner_q == OwnerHost) |-> host_req_i.req, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Write data is the host's bus even when acquisition owns the port, so it counts only on writes
  logic [CodeMemAddrW+CodeMemWordW:0] cm_payload;

  assign cm_payload = {cm_req_o.we, cm_req_o.addr, cm_req_o.we ? cm_req_o.wdata : '0};
`endif

  `MSL_ASSERT_HANDSHAKE(CodeMemRequest, cm_req_o.req, cm_ack_i, cm_payload, clk_i, rst_ni)

endmodule
