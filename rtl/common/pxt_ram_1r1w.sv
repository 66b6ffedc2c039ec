// One-read one-write RAM wrapper

module pxt_ram_1r1w #(
    parameter int unsigned Depth      = 2,
    parameter int unsigned Width      = 8,
    parameter int unsigned MacroDepth = 0,
    parameter int unsigned MacroWidth = 0
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(Depth)-1:0] wr_addr,
    input  logic [Width-1:0]         wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(Depth)-1:0] rd_addr,
    output logic [Width-1:0]         rd_data
);

  localparam int unsigned FlopBits  = 4096;
  localparam int unsigned NumMacro  = 3;
  localparam int unsigned MaxMacros = 64;

  function automatic int unsigned macro_depth(int unsigned sel);
    case (sel)
      0:       return 64;
      1:       return 128;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned sel);
    case (sel)
      0, 1:    return 64;
      default: return 46;
    endcase
  endfunction

  // Area in 1/1000 um^2
  function automatic longint macro_area(int unsigned sel);
    case (sel)
      0:       return 229324;
      1:       return 275188;
      default: return 82413;
    endcase
  endfunction

  function automatic int unsigned macro_tiles(int unsigned sel);
    return ((Depth + macro_depth(sel) - 1) / macro_depth(sel)) *
           ((Width + macro_width(sel) - 1) / macro_width(sel));
  endfunction

  function automatic int unsigned pick_macro();
    int unsigned best;
    best = 0;
    for (int unsigned s = 0; s < NumMacro; s++) begin
      if (MacroDepth != 0 && MacroWidth != 0) begin
        if (macro_depth(s) == MacroDepth && macro_width(s) == MacroWidth) begin
          return s;
        end
      end else if (macro_tiles(s) < macro_tiles(best) ||
                   (macro_tiles(s) == macro_tiles(best) &&
                    longint'(macro_tiles(s)) * macro_area(s) <
                    longint'(macro_tiles(best)) * macro_area(best))) begin
        best = s;
      end
    end
    if (MacroDepth != 0 && MacroWidth != 0) begin
      return NumMacro;  // no such macro
    end
    return best;
  endfunction

  if (Depth < 2 || Width < 1) begin : g_bad_size
    $error("pxt_ram_1r1w: Depth must be at least 2 and Width at least 1");
  end

  if (Depth * Width <= FlopBits && (MacroDepth == 0 || MacroWidth == 0)) begin : g_flops

    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data_q <= mem[rd_addr];
      end
    end

    assign rd_data = rd_data_q;

  end else begin : g_macros

    localparam int unsigned Sel  = pick_macro();
    localparam int unsigned MD   = macro_depth(Sel);
    localparam int unsigned MW   = macro_width(Sel);
    localparam int unsigned MAW  = $clog2(MD);
    localparam int unsigned Rows = (Depth + MD - 1) / MD;
    localparam int unsigned Cols = (Width + MW - 1) / MW;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    if (Sel >= NumMacro) begin : g_bad_macro
      $error("pxt_ram_1r1w: no fakeregfile macro is %0dx%0d", MacroDepth, MacroWidth);
    end
    if (Rows * Cols > MaxMacros) begin : g_too_many
      $error("pxt_ram_1r1w: %0dx%0d needs %0d regfile macros", Depth, Width, Rows * Cols);
    end

    logic [MAW-1:0]               waddr_lo;
    // Zero-extended addresses, so that the macro address is a plain slice
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MAW+$bits(wr_addr)-1:0] waddr_ext;
    logic [MAW+$bits(rd_addr)-1:0] raddr_ext;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MAW-1:0]               raddr_lo;
    logic [RowW-1:0]              wrow;
    logic [RowW-1:0]              rrow;
    logic [RowW-1:0]              rrow_q;
    logic [Cols*MW-1:0]           wd_pad;
    logic [Rows-1:0][Cols*MW-1:0] rd_rows;

    // Address split: low bits into every macro, high bits pick the row
    always_comb begin
      waddr_ext         = {{MAW{1'b0}}, wr_addr};
      raddr_ext         = {{MAW{1'b0}}, rd_addr};
      waddr_lo          = waddr_ext[MAW-1:0];
      raddr_lo          = raddr_ext[MAW-1:0];
      wrow              = '0;
      rrow              = '0;
      if (Rows > 1) begin
        wrow = waddr_ext[MAW+:RowW];
        rrow = raddr_ext[MAW+:RowW];
      end
      wd_pad            = '0;
      wd_pad[Width-1:0] = wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rrow_q <= rrow;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic wen;
      logic ren;
      assign wen = wr_en && (wrow == RowW'(r));
      assign ren = rd_en && (rrow == RowW'(r));
      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MW-1:0] wd;
        logic [MW-1:0] rd;
        assign wd = wd_pad[c*MW+:MW];
        assign rd_rows[r][c*MW+:MW] = rd;
        if (Sel == 0) begin : g_m
          fakeregfile_64x64 u_macro (
              .rclk(clk), .wclk(clk), .ren_in(ren), .wen_in(wen),
              .raddr_in(raddr_lo), .waddr_in(waddr_lo), .wdata_in(wd),
              .wmask_in({MW{1'b1}}), .rdata_out(rd));
        end else if (Sel == 1) begin : g_m
          fakeregfile_128x64 u_macro (
              .rclk(clk), .wclk(clk), .ren_in(ren), .wen_in(wen),
              .raddr_in(raddr_lo), .waddr_in(waddr_lo), .wdata_in(wd),
              .wmask_in({MW{1'b1}}), .rdata_out(rd));
        end else begin : g_m
          fakeregfile_32x46 u_macro (
              .rclk(clk), .wclk(clk), .ren_in(ren), .wen_in(wen),
              .raddr_in(raddr_lo), .waddr_in(waddr_lo), .wdata_in(wd),
              .wmask_in({MW{1'b1}}), .rdata_out(rd));
        end
      end
    end

    // Padding bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Cols*MW-1:0] rd_sel;
    /* verilator lint_on UNUSEDSIGNAL */
    always_comb begin
      rd_sel = rd_rows[0];
      for (int unsigned i = 1; i < Rows; i++) begin
        if (rrow_q == RowW'(i)) begin
          rd_sel = rd_rows[i];
        end
      end
    end
    assign rd_data = rd_sel[Width-1:0];

  end

endmodule
