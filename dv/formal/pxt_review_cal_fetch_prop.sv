// Calibration fetch read address hold

module pxt_review_cal_fetch_prop
  import pxt_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic [AxiAddrW-1:0] m_axi_araddr,
    input logic [ AxiLenW-1:0] m_axi_arlen
);

  logic                wait_q;
  logic [AxiAddrW-1:0] addr_q;
  logic [ AxiLenW-1:0] len_q;

  // Remember an address offered and not taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
      addr_q <= '0;
      len_q  <= '0;
    end else begin
      wait_q <= m_axi_arvalid && !m_axi_arready;
      addr_q <= m_axi_araddr;
      len_q  <= m_axi_arlen;
    end
  end

  // Reach an address held through a wait
  always_comb begin
    if (rst_n) begin
      cover (wait_q && m_axi_arready);
    end
  end

  // An address once offered stays, unchanged, until it is taken
  always_comb begin
    if (rst_n) begin
      assert (!wait_q || (m_axi_arvalid && m_axi_araddr == addr_q && m_axi_arlen == len_q));
    end
  end

endmodule

bind pxt_cal_fetch pxt_review_cal_fetch_prop u_pxt_review_cal_fetch_prop (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen)
);
