// FIFO

module pxt_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [Width-1:0]           in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [Width-1:0]           out_data,
    output logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned CntW     = $clog2(Depth + 1);
  localparam int unsigned PtrW     = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned FlopBits = 4096;

  if (Depth < 1 || Width < 1) begin : g_bad_size
    $error("pxt_fifo: Depth and Width must be at least 1");
  end

  logic            push;
  logic            pop;
  logic [CntW-1:0] count_q;
  logic [CntW-1:0] count_d;
  logic            full_q;
  logic            valid_q;

  assign push = in_valid && !full_q;
  assign pop  = out_valid && out_ready;

  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      full_q  <= 1'b0;
    end else begin
      count_q <= count_d;
      full_q  <= (count_d == CntW'(Depth));
    end
  end

  assign in_ready  = !full_q;
  assign count     = count_q;
  assign out_valid = valid_q;

  function automatic logic [PtrW-1:0] ptr_next(logic [PtrW-1:0] ptr);
    if (ptr == PtrW'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;

  if (Width * Depth <= FlopBits || Depth <= 2) begin : g_flops

    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        valid_q  <= 1'b0;
      end else begin
        if (push) begin
          wr_ptr_q <= ptr_next(wr_ptr_q);
        end
        if (pop) begin
          rd_ptr_q <= ptr_next(rd_ptr_q);
        end
        valid_q <= (count_d != '0);
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        mem[wr_ptr_q] <= in_data;
      end
    end

    // Read mux written out so that no index passes the end of mem
    always_comb begin
      out_data = mem[0];
      for (int unsigned i = 1; i < Depth; i++) begin
        if (rd_ptr_q == PtrW'(i)) begin
          out_data = mem[i];
        end
      end
    end

  end else begin : g_ram

    // Beats in the RAM not yet read, a read under way, the output stage
    logic [CntW-1:0]  ram_cnt_q;
    logic             bypass;
    logic             ram_push;
    logic             ost_push;
    logic             rd_issue;
    logic             inflight_q;
    logic [1:0]       ost_cnt_q;
    logic [1:0]       ost_cnt_d;
    logic             ost_wr_q;
    logic             ost_rd_q;
    logic [Width-1:0] ost_mem[2];
    logic [Width-1:0] ram_rd_data;

    // bypass: a push skips the RAM when nothing older is in it or on its
    //   way out of it, and the output stage has room after this cycle's pop.
    // rd_issue: read when the RAM holds a beat and the output stage will
    //   have room for it after this cycle's pop (stage plus read under way
    //   stays <= 2).
    always_comb begin
      bypass   = push && (ram_cnt_q == '0) && !inflight_q && (ost_cnt_q != 2'd2 || pop);
      ram_push = push && !bypass;
      ost_push = inflight_q || bypass;
      rd_issue = (ram_cnt_q != '0) && ((ost_cnt_q + {1'b0, inflight_q}) != 2'd2 || pop);
    end

    always_comb begin
      ost_cnt_d = ost_cnt_q;
      if (ost_push && !pop) begin
        ost_cnt_d = ost_cnt_q + 2'd1;
      end else if (pop && !ost_push) begin
        ost_cnt_d = ost_cnt_q - 2'd1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q   <= '0;
        rd_ptr_q   <= '0;
        ram_cnt_q  <= '0;
        inflight_q <= 1'b0;
        ost_cnt_q  <= '0;
        ost_wr_q   <= 1'b0;
        ost_rd_q   <= 1'b0;
        valid_q    <= 1'b0;
      end else begin
        if (ram_push) begin
          wr_ptr_q <= ptr_next(wr_ptr_q);
        end
        if (rd_issue) begin
          rd_ptr_q <= ptr_next(rd_ptr_q);
        end
        if (ram_push && !rd_issue) begin
          ram_cnt_q <= ram_cnt_q + 1'b1;
        end else if (rd_issue && !ram_push) begin
          ram_cnt_q <= ram_cnt_q - 1'b1;
        end
        inflight_q <= rd_issue;
        ost_cnt_q  <= ost_cnt_d;
        if (ost_push) begin
          ost_wr_q <= !ost_wr_q;
        end
        if (pop) begin
          ost_rd_q <= !ost_rd_q;
        end
        valid_q <= (ost_cnt_d != 2'd0);
      end
    end

    always_ff @(posedge clk) begin
      if (inflight_q) begin
        ost_mem[ost_wr_q] <= ram_rd_data;
      end else if (bypass) begin
        ost_mem[ost_wr_q] <= in_data;
      end
    end

    pxt_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_push),
        .wr_addr(wr_ptr_q),
        .wr_data(in_data),
        .rd_en  (rd_issue),
        .rd_addr(rd_ptr_q),
        .rd_data(ram_rd_data)
    );

    assign out_data = ost_mem[ost_rd_q];

  end

endmodule
