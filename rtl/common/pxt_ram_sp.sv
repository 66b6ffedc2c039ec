// Single-port RAM wrapper

module pxt_ram_sp #(
    parameter int unsigned Depth      = 2,
    parameter int unsigned Width      = 8,
    parameter int unsigned MacroDepth = 0,
    parameter int unsigned MacroWidth = 0
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [Width-1:0]         wdata,
    output logic [Width-1:0]         rdata
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned NumMacro = 9;

  function automatic int unsigned macro_depth(int unsigned sel);
    case (sel)
      0:       return 2048;
      1, 2, 8: return 256;
      7:       return 128;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned sel);
    case (sel)
      0:       return 39;
      1:       return 32;
      2:       return 34;
      3:       return 21;
      4:       return 25;
      5:       return 28;
      7:       return 64;
      default: return 256;
    endcase
  endfunction

  // Area in 1/1000 um^2
  function automatic longint macro_area(int unsigned sel);
    case (sel)
      0:       return 3353857;
      1:       return 343985;
      2:       return 365484;
      3:       return 56435;
      4:       return 67185;
      5:       return 75247;
      6:       return 1517411;
      7:       return 343985;
      default: return 2751883;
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
    $error("pxt_ram_sp: Depth must be at least 2 and Width at least 1");
  end

  if (Depth * Width <= FlopBits && (MacroDepth == 0 || MacroWidth == 0)) begin : g_flops

    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata_q <= mem[addr];
        end
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macros

    localparam int unsigned Sel  = pick_macro();
    localparam int unsigned MD   = macro_depth(Sel);
    localparam int unsigned MW   = macro_width(Sel);
    localparam int unsigned MAW  = $clog2(MD);
    localparam int unsigned Rows = (Depth + MD - 1) / MD;
    localparam int unsigned Cols = (Width + MW - 1) / MW;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    if (Sel >= NumMacro) begin : g_bad_macro
      $error("pxt_ram_sp: no fakeram7 macro is %0dx%0d", MacroDepth, MacroWidth);
    end

    logic [MAW-1:0]              addr_lo;
    // Zero-extended address, so that the macro address is a plain slice
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MAW+$bits(addr)-1:0]  addr_ext;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [RowW-1:0]             row;
    logic [RowW-1:0]             row_q;
    logic [Cols*MW-1:0]          wd_pad;
    logic [Rows-1:0][Cols*MW-1:0] rd_rows;

    // Address split: low bits into every macro, high bits pick the row
    always_comb begin
      addr_ext          = {{MAW{1'b0}}, addr};
      addr_lo           = addr_ext[MAW-1:0];
      row               = '0;
      if (Rows > 1) begin
        row = addr_ext[MAW+:RowW];
      end
      wd_pad            = '0;
      wd_pad[Width-1:0] = wdata;
    end

    // Row of the last read, to select its read data
    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ce;
      assign ce = en && (row == RowW'(r));
      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MW-1:0] wd;
        logic [MW-1:0] rd;
        assign wd = wd_pad[c*MW+:MW];
        assign rd_rows[r][c*MW+:MW] = rd;
        if (Sel == 0) begin : g_m
          fakeram7_2048x39 u_macro (
              .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr_lo), .wd_in(wd), .rd_out(rd));
        end else if (Sel == 1) begin : g_m
          fakeram7_256x32 u_macro (
              .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr_lo), .wd_in(wd), .rd_out(rd));
        end else if (Sel == 2) begin : g_m
          fakeram7_256x34 u_macro (
              .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr_lo), .wd_in(wd), .rd_out(rd));
        end else if (Sel == 3) begin : g_m
          fakeram7_64x21 u_macro (
              .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr_lo), .wd_in(wd), .rd_out(rd));
        end else if (Sel == 4) begin : g_m
          fakeram7_64x25 u_macro (
              .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr_lo), .wd_in(wd), .rd_out(rd));
        end else if (Sel == 5) begin : g_m
          fakeram7_64x28 u_macro (
              .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr_lo), .wd_in(wd), .rd_out(rd));
        end else if (Sel == 6) begin : g_m
          fakeram7_64x256 u_macro (
              .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr_lo), .wd_in(wd), .rd_out(rd));
        end else if (Sel == 7) begin : g_m
          fakeram7_128x64 u_macro (
              .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr_lo), .wd_in(wd), .rd_out(rd));
        end else begin : g_m
          fakeram7_256x256 u_macro (
              .clk(clk), .ce_in(ce), .we_in(we), .addr_in(addr_lo), .wd_in(wd), .rd_out(rd));
        end
      end
    end

    // Padding bits of the last column and of the last row are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Cols*MW-1:0] rd_sel;
    /* verilator lint_on UNUSEDSIGNAL */
    always_comb begin
      rd_sel = rd_rows[0];
      for (int unsigned i = 1; i < Rows; i++) begin
        if (row_q == RowW'(i)) begin
          rd_sel = rd_rows[i];
        end
      end
    end
    assign rdata  = rd_sel[Width-1:0];

  end

endmodule
