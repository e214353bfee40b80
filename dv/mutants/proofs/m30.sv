`include "chv_defs.vh"
`default_nettype none

module mutant_miter #(
    parameter ROWS   = 64,
    parameter ROW_W  = 6,
    parameter GROUP  = 4,
    parameter WORD_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                    init_en,
    input logic [       ROW_W-1:0] init_row,
    input logic [`CHV_PRIOR_W-1:0] init_prior,
    input logic [       ROW_W-1:0] rd_row,
    input logic                    set_en,
    input logic                    wb_en,
    input logic [       ROW_W-1:0] wb_row,
    input logic [ `CHV_POST_W-1:0] wb_post,
    input logic                    wb_last,
    input logic [       ROW_W-1:0] os_row,
    input logic                    os_en,
    input logic                    os_first,
    input logic                    os_raise,
    input logic                    os_history_en,
    input logic [   `CHV_HIST-1:0] os_history_new,
    input logic                    copy_last,
    input logic                    copy_best_post,
    input logic                    copy_best_last,
    input logic [      WORD_W-1:0] corr_addr
);

  logic reset_done = 1'b0;
  always_ff @(posedge clk) reset_done <= 1'b1;
  wire shared_rst_n = reset_done & rst_n;

  // the decoder visits a row with its first flag before any later check of the sweep
  logic [ROWS-1:0] visited = '0;
  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) begin
      if (init_en && init_row == row) begin
        visited[row] <= 1'b0;
      end else if (os_en && os_row == row) begin
        visited[row] <= 1'b1;
      end
    end
  end
  always_comb if (reset_done && os_en && !os_first) assume (visited[os_row]);

  // rows are loaded while no sweep runs
  always_comb if (reset_done) assume (!(init_en && os_en));

  wire [`CHV_POST_W-1:0] gold_rd_post;
  wire [`CHV_POST_W-1:0] mutant_rd_post;
  wire gold_rd_hd;
  wire mutant_rd_hd;
  wire gold_rd_pending;
  wire mutant_rd_pending;
  wire gold_os_touch;
  wire mutant_os_touch;
  wire [`CHV_HIST-2:0] gold_os_history;
  wire [`CHV_HIST-2:0] mutant_os_history;
  wire [GROUP-1:0] gold_corr_bits;
  wire [GROUP-1:0] mutant_corr_bits;

  // touch update as the unit computes it around each bank
  wire gold_touch_new = (gold_os_touch & ~os_first) | os_raise;
  wire mutant_touch_new = (mutant_os_touch & ~os_first) | os_raise;

  chv_vnu_bank #(
      .ROWS  (ROWS),
      .ROW_W (ROW_W),
      .GROUP (GROUP),
      .WORD_W(WORD_W)
  ) u_gold (
      .clk           (clk),
      .rst_n         (shared_rst_n),
      .init_en       (init_en),
      .init_row      (init_row),
      .init_prior    (init_prior),
      .rd_row        (rd_row),
      .rd_post       (gold_rd_post),
      .rd_hd         (gold_rd_hd),
      .rd_pending    (gold_rd_pending),
      .set_en        (set_en),
      .wb_en         (wb_en),
      .wb_row        (wb_row),
      .wb_post       (wb_post),
      .wb_last       (wb_last),
      .os_row        (os_row),
      .os_touch      (gold_os_touch),
      .os_history    (gold_os_history),
      .os_en         (os_en),
      .os_touch_new  (gold_touch_new),
      .os_history_en (os_history_en),
      .os_history_new(os_history_new),
      .copy_last     (copy_last),
      .copy_best_post(copy_best_post),
      .copy_best_last(copy_best_last),
      .corr_addr     (corr_addr),
      .corr_bits     (gold_corr_bits)
  );

  chv_vnu_bank_mutant #(
      .ROWS  (ROWS),
      .ROW_W (ROW_W),
      .GROUP (GROUP),
      .WORD_W(WORD_W)
  ) u_mutant (
      .clk           (clk),
      .rst_n         (shared_rst_n),
      .init_en       (init_en),
      .init_row      (init_row),
      .init_prior    (init_prior),
      .rd_row        (rd_row),
      .rd_post       (mutant_rd_post),
      .rd_hd         (mutant_rd_hd),
      .rd_pending    (mutant_rd_pending),
      .set_en        (set_en),
      .wb_en         (wb_en),
      .wb_row        (wb_row),
      .wb_post       (wb_post),
      .wb_last       (wb_last),
      .os_row        (os_row),
      .os_touch      (mutant_os_touch),
      .os_history    (mutant_os_history),
      .os_en         (os_en),
      .os_touch_new  (mutant_touch_new),
      .os_history_en (os_history_en),
      .os_history_new(os_history_new),
      .copy_last     (copy_last),
      .copy_best_post(copy_best_post),
      .copy_best_last(copy_best_last),
      .corr_addr     (corr_addr),
      .corr_bits     (mutant_corr_bits)
  );

  // the touch bit leaves the bank only through the update of a visit
  always_comb begin
    if (reset_done) begin
      assert (gold_rd_post == mutant_rd_post);
      assert (gold_rd_hd == mutant_rd_hd);
      assert (gold_rd_pending == mutant_rd_pending);
      assert (gold_os_history == mutant_os_history);
      assert (gold_corr_bits == mutant_corr_bits);
      if (os_en) assert (gold_touch_new == mutant_touch_new);
    end
  end

endmodule

`default_nettype wire
