// Level table window

module pxt_regs_level
  import pxt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB setup phase
    input  logic                setup,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic                pwrite,
    output logic                addr_level,
    output logic                busy,
    output logic [ApbDataW-1:0] rdata,

    // Discriminator port
    output logic                   regs_state_level_req,
    output logic [IonIdxW+1:0]     regs_state_level_addr,
    input  logic                   state_regs_level_ack,
    input  logic [ApbDataW-1:0]    state_regs_level_data
);

  localparam logic [ApbAddrW-1:0] AddrLevelFirst = 16'h0800;
  localparam logic [ApbAddrW-1:0] AddrLevelLast = 16'h0BFC;
  localparam int unsigned LevelAddrW = IonIdxW + 2;

  logic                  req_q;
  logic [LevelAddrW-1:0] addr_q;
  logic [  ApbDataW-1:0] rdata_q;

  // Track in [9:4], word in [3:2]
  assign addr_level = paddr[1:0] == 2'b00 && paddr >= AddrLevelFirst && paddr <= AddrLevelLast;

  // Hold the request until the discriminator answers. Writes never reach it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q   <= 1'b0;
      addr_q  <= '0;
      rdata_q <= '0;
    end else begin
      if (setup && addr_level && !pwrite) begin
        req_q  <= 1'b1;
        addr_q <= paddr[LevelAddrW+1:2];
      end else if (req_q && state_regs_level_ack) begin
        req_q <= 1'b0;
      end
      if (req_q && state_regs_level_ack) begin
        rdata_q <= state_regs_level_data;
      end
    end
  end

  assign busy                  = req_q;
  assign rdata                 = rdata_q;
  assign regs_state_level_req  = req_q;
  assign regs_state_level_addr = addr_q;

endmodule
