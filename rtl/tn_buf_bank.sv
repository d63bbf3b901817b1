module tn_buf_bank
  import tn_pkg::*;
#(
    parameter  int unsigned NUM_CELLS = 32768,
    localparam int unsigned ROWS      = NUM_CELLS / NUM_BANKS,
    localparam int unsigned ROW_IDX_W = $clog2(ROWS)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_data_rd,
    input  logic [  ROW_IDX_W-1:0]                i_data_rd_row,
    input  logic                                  i_data_wr,
    input  logic [  ROW_IDX_W-1:0]                i_data_wr_row,
    input  logic [CELL_DATA_W-1:0]                i_wr_data,
    input  logic                                  i_rdata_en,
    output logic [CELL_DATA_W-1:0]                o_rdata,
    input  logic                                  i_link_rd,
    input  logic [  ROW_IDX_W-1:0]                i_link_rd_row,
    input  logic [            1:0]                i_link_wr,
    input  logic [            1:0][ROW_IDX_W-1:0] i_link_wr_row,
    input  logic [            1:0]                i_skip_wr,
    input  logic [            1:0][ROW_IDX_W-1:0] i_skip_wr_row,
    input  logic [            1:0][   CELL_W-1:0] i_wr_next,
    output logic [     CELL_W-1:0]                o_link_next,
    output logic [     CELL_W-1:0]                o_skip_next,
    input  logic                                  i_copy_rd,
    input  logic [  ROW_IDX_W-1:0]                i_copy_rd_row,
    output logic [     CELL_W-1:0]                o_copy_next,
    output logic [            2:0]                o_overflow
);

  logic [CELL_DATA_W-1:0] ram_rdata;
  logic [CELL_DATA_W-1:0] rdata_r;
  logic [            2:0] overflow;
  logic [            2:0] overflow_r;

  // cell data
  tn_ram_sp #(
      .WIDTH(CELL_DATA_W),
      .DEPTH(ROWS)
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_data_rd),
      .i_raddr(i_data_rd_row),
      .i_we   (i_data_wr),
      .i_waddr(i_data_wr_row),
      .i_wdata(i_wr_data),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (i_rdata_en) rdata_r <= ram_rdata;
  end

  assign o_rdata = rdata_r;

  // links
  tn_buf_link #(
      .ROWS(ROWS)
  ) u_link (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_link_wr),
      .i_wr_row  (i_link_wr_row),
      .i_wr_next (i_wr_next),
      .i_rd_en   (i_link_rd),
      .i_rd_row  (i_link_rd_row),
      .o_rd_next (o_link_next),
      .o_overflow(overflow[0])
  );

  // a bank can owe a skip to the last two cells of every port, so its queue is twice as deep
  tn_buf_link #(
      .ROWS       (ROWS),
      .QUEUE_DEPTH(2 * MAX_PORTS)
  ) u_skip (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_skip_wr),
      .i_wr_row  (i_skip_wr_row),
      .i_wr_next (i_wr_next),
      .i_rd_en   (i_link_rd),
      .i_rd_row  (i_link_rd_row),
      .o_rd_next (o_skip_next),
      .o_overflow(overflow[1])
  );

  // link copy for the link-only reads
  tn_buf_link #(
      .ROWS(ROWS)
  ) u_copy (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_link_wr),
      .i_wr_row  (i_link_wr_row),
      .i_wr_next (i_wr_next),
      .i_rd_en   (i_copy_rd),
      .i_rd_row  (i_copy_rd_row),
      .o_rd_next (o_copy_next),
      .o_overflow(overflow[2])
  );

  // queue overflow
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) overflow_r <= '0;
    else overflow_r <= overflow;
  end

  assign o_overflow = overflow_r;

endmodule
