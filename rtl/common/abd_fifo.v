// Flop FIFO with registered count
module abd_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter integer AW    = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [     AW:0] count
);

  reg  [WIDTH-1:0] mem_reg  [0:DEPTH-1];
  reg  [   AW-1:0] wr_ptr_reg;
  reg  [   AW-1:0] rd_ptr_reg;
  reg  [     AW:0] count_reg;

  wire             push = s_valid && s_ready;
  wire             pop = m_valid && m_ready;

  assign s_ready = (count_reg != DEPTH[AW:0]);
  assign m_valid = (count_reg != {(AW + 1) {1'b0}});
  assign m_data  = mem_reg[rd_ptr_reg];
  assign count   = count_reg;

  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg] <= s_data;
    end
  end

  // Pointers
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg <= {AW{1'b0}};
      rd_ptr_reg <= {AW{1'b0}};
      count_reg  <= {(AW + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == DEPTH[AW-1:0] - 1'b1) ? {AW{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == DEPTH[AW-1:0] - 1'b1) ? {AW{1'b0}} : rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{AW{1'b0}}, push} - {{AW{1'b0}}, pop};
    end
  end

endmodule
