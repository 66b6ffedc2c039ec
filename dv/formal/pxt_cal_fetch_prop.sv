// Calibration fetch formal properties

module pxt_cal_fetch_prop
  import pxt_pkg::*;
  import pxt_cal_pkg::*;
#(
    localparam int unsigned DescCountW = $clog2(MaxOutstanding + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      m_axi_arvalid,
    input logic                      m_axi_arready,
    input logic     [  AxiAddrW-1:0] m_axi_araddr,
    input logic     [   AxiLenW-1:0] m_axi_arlen,
    input logic                      m_axi_rvalid,
    input logic                      m_axi_rready,
    input logic                      m_axi_rlast,
    // Only the window size is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pxt_cfg_t                  regs_cal_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [  AxiAddrW-1:0] regs_cal_offset_base,
    input logic     [  AxiAddrW-1:0] regs_cal_gain_base,
    input logic     [   StrideW-1:0] regs_cal_stride,
    input logic     [  AxiAddrW-1:0] regs_cal_bad_base,
    // Internal state
    input logic     [DescCountW-1:0] desc_count,
    input logic     [DescCountW-1:0] read_open,
    input logic                      r_valid,
    input logic                      r_last,
    input logic                      beat_map,
    input logic                      beat_list,
    input logic                      plan_valid,
    input logic                      plan_setup,
    input logic                      plan_sum,
    input logic     [   StrideW-1:0] stride,
    input logic     [  AxiAddrW-1:0] offset_base,
    input logic     [  AxiAddrW-1:0] gain_base,
    input logic     [  AxiAddrW-1:0] row_product,
    input logic     [  AxiAddrW-1:0] offset_row,
    input logic     [  AxiAddrW-1:0] gain_row,
    input logic                      fill_busy,
    input logic     [  AxiAddrW-1:0] fill_addr,
    input logic     [  AxiAddrW-1:0] fill_gain_addr,
    input logic     [  AxiAddrW-1:0] list_addr
);

  localparam int unsigned BeatBytes = 8;
  localparam int unsigned BlockBytes = 128;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned MaxBeats = 16;
  localparam int unsigned MinWidth = 16;
  localparam int unsigned MinHeight = 8;
  localparam int unsigned MaxHeight = 128;

  logic                  reset_seen_q;
  logic                  ar_fire;
  logic                  r_fire;
  logic [DescCountW-1:0] open_q;
  logic                  beat_open_q;

  // Reset in the first cycle only
  pxt_formal_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Note the reset cycle
  always_ff @(posedge clk) begin
    reset_seen_q <= !rst_n;
  end

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;

  // Count accepted bursts not yet ended by their last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '0;
      beat_open_q <= 1'b0;
    end else begin
      open_q <= open_q + DescCountW'(ar_fire) - DescCountW'(r_fire && m_axi_rlast && open_q != '0);
      beat_open_q <= r_fire && open_q != '0;
    end
  end

  // Environment: register rules, and a memory that may send a read beat in
  // any cycle, owed or not
  always_comb begin
    if (rst_n) begin
      assume (32'(regs_cal_cfg.win_width) >= MinWidth && 32'(regs_cal_cfg.win_width) <= MaxWidth);
      assume (32'(regs_cal_cfg.win_height) >= MinHeight &&
              32'(regs_cal_cfg.win_height) <= MaxHeight);
      assume (regs_cal_offset_base[2:0] == '0);
      assume (regs_cal_gain_base[2:0] == '0);
      assume (regs_cal_stride[2:0] == '0);
      assume (regs_cal_bad_base[2:0] == '0);
    end
  end

  // Reach a full set of bursts, a long burst and a burst ending at a page
  always_comb begin
    if (rst_n) begin
      cover (32'(open_q) == MaxOutstanding);
      cover (m_axi_arvalid && 32'(m_axi_arlen) + 1 == MaxBeats);
      cover (m_axi_arvalid && m_axi_araddr[11:0] + 12'((32'(m_axi_arlen) + 1) * BeatBytes) == '0);
      cover (beat_list && r_last);
      cover (r_fire && open_q == '0 && m_axi_arvalid);
      cover (r_fire && open_q == '0 && desc_count != '0 && !m_axi_arvalid);
    end
  end

  // Lemmas on the descriptor count and the address alignment
  always_comb begin
    if (rst_n) begin
      assert (!plan_valid || (stride[2:0] == '0 && offset_base[2:0] == '0 && gain_base[2:0] == '0));
      assert (!plan_valid || plan_setup || row_product[2:0] == '0);
      assert (!plan_valid || plan_setup || plan_sum ||
              (offset_row[2:0] == '0 && gain_row[2:0] == '0));
      assert (!fill_busy || (fill_addr[2:0] == '0 && fill_gain_addr[2:0] == '0));
      assert (list_addr[2:0] == '0);
      assert (!m_axi_arvalid || (m_axi_araddr[2:0] == '0 &&
              32'(m_axi_araddr[6:0]) + (32'(m_axi_arlen) + 1) * BeatBytes <= BlockBytes));
      assert (desc_count == open_q + DescCountW'(m_axi_arvalid) + DescCountW'(r_valid && r_last));
      assert (read_open == open_q);
    end
  end

  // Burst length, page, outstanding reads and read data
  always_comb begin
    if (rst_n) begin
      assert (!m_axi_arvalid || 32'(m_axi_arlen) < MaxBeats);
      assert (!m_axi_arvalid ||
              32'(m_axi_araddr[11:0]) + (32'(m_axi_arlen) + 1) * BeatBytes <= PageBytes);
      assert (32'(open_q) <= MaxOutstanding);
      assert (32'(desc_count) <= MaxOutstanding);
      assert (!r_valid || (beat_open_q && desc_count != '0));
      assert (!(beat_map || beat_list) || beat_open_q);
      assert (!reset_seen_q || (!m_axi_arvalid && !m_axi_rready));
    end
  end

endmodule

bind pxt_cal_fetch pxt_cal_fetch_prop u_pxt_cal_fetch_prop (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_araddr        (m_axi_araddr),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .m_axi_rlast         (m_axi_rlast),
    .regs_cal_cfg        (regs_cal_cfg),
    .regs_cal_offset_base(regs_cal_offset_base),
    .regs_cal_gain_base  (regs_cal_gain_base),
    .regs_cal_stride     (regs_cal_stride),
    .regs_cal_bad_base   (regs_cal_bad_base),
    .desc_count          (desc_count_q),
    .read_open           (read_open_q),
    .r_valid             (r_valid_q),
    .r_last              (r_last_q),
    .beat_map            (beat_map),
    .beat_list           (beat_list),
    .plan_valid          (plan_valid_q),
    .plan_setup          (plan_setup_q),
    .plan_sum            (plan_sum_q),
    .stride              (stride_q),
    .offset_base         (offset_base_q),
    .gain_base           (gain_base_q),
    .row_product         (row_product_q),
    .offset_row          (offset_row_q),
    .gain_row            (gain_row_q),
    .fill_busy           (fill_busy_q),
    .fill_addr           (fill_addr_q),
    .fill_gain_addr      (fill_gain_addr_q),
    .list_addr           (u_list.ptr_q)
);
