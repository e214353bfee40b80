`include "chv_defs.vh"

module chv_vnu_bank #(
    parameter ROWS   = 64,
    parameter ROW_W  = 6,
    parameter GROUP  = 1,
    parameter WORD_W = 6
) (
    input clk,
    input rst_n,

    input                    init_en,
    input [       ROW_W-1:0] init_row,
    input [`CHV_PRIOR_W-1:0] init_prior,

    input  [      ROW_W-1:0] rd_row,
    output [`CHV_POST_W-1:0] rd_post,
    output                   rd_hd,
    output                   rd_pending,
    input                    set_en,

    input                   wb_en,
    input [      ROW_W-1:0] wb_row,
    input [`CHV_POST_W-1:0] wb_post,
    input                   wb_last,

    input  [    ROW_W-1:0] os_row,
    output                 os_touch,
    output [`CHV_HIST-1:0] os_history,
    input                  os_en,
    input                  os_touch_new,
    input                  os_history_en,
    input  [`CHV_HIST-1:0] os_history_new,

    input copy_last,
    input copy_best_post,
    input copy_best_last,

    input  [WORD_W-1:0] corr_addr,
    output [ GROUP-1:0] corr_bits
);

  localparam POST_W = `CHV_POST_W;
  localparam PRIOR_W = `CHV_PRIOR_W;
  localparam HIST_W = `CHV_HIST;

  reg  [ POST_W-2:0] post_low_reg[0:ROWS-1];
  reg  [   ROWS-1:0] post_sign_reg;
  reg  [ HIST_W-1:0] history_reg [0:ROWS-1];
  reg  [   ROWS-1:0] hd_reg;
  reg  [   ROWS-1:0] touch_reg;
  reg  [   ROWS-1:0] pending_reg;
  reg  [   ROWS-1:0] pending_next;
  reg  [   ROWS-1:0] last_reg;
  reg  [   ROWS-1:0] best_reg;

  // prior -32 is taken as -31
  wire [PRIOR_W-1:0] prior_limited;
  wire [ POST_W-1:0] prior_post;

  assign prior_limited = (init_prior == {1'b1, {(PRIOR_W - 1) {1'b0}}}) ?
      {1'b1, {(PRIOR_W - 2) {1'b0}}, 1'b1} : init_prior;
  assign prior_post = {{(POST_W - PRIOR_W) {prior_limited[PRIOR_W-1]}}, prior_limited};

  // reads
  assign rd_post = {post_sign_reg[rd_row], post_low_reg[rd_row]};
  assign rd_hd = hd_reg[rd_row];
  assign rd_pending = pending_reg[rd_row];
  assign os_touch = touch_reg[os_row];
  assign os_history = history_reg[os_row];

  // signs kept as a vector for the copies
  always @(posedge clk) begin
    if (init_en) begin
      post_sign_reg[init_row] <= prior_post[POST_W-1];
      post_low_reg[init_row]  <= prior_post[POST_W-2:0];
      hd_reg[init_row]        <= prior_post[POST_W-1];
    end else if (wb_en) begin
      post_sign_reg[wb_row] <= wb_post[POST_W-1];
      post_low_reg[wb_row]  <= wb_post[POST_W-2:0];
      if (wb_last) begin
        hd_reg[wb_row] <= wb_post[POST_W-1];
      end
    end
  end

  // pending bits, a set from RD wins over a clear from WB on the same row
  always @* begin
    pending_next = pending_reg;
    if (init_en) begin
      pending_next[init_row] = 1'b0;
    end else begin
      if (wb_en) begin
        pending_next[wb_row] = 1'b0;
      end
      if (set_en) begin
        pending_next[rd_row] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {ROWS{1'b0}};
    end else begin
      pending_reg <= pending_next;
    end
  end

  // touch and history
  always @(posedge clk) begin
    if (init_en) begin
      touch_reg[init_row]   <= 1'b0;
      history_reg[init_row] <= {HIST_W{1'b0}};
    end else if (os_en) begin
      touch_reg[os_row] <= os_touch_new;
      if (os_history_en) begin
        history_reg[os_row] <= os_history_new;
      end
    end
  end

  // hard decision arrays
  always @(posedge clk) begin
    if (copy_last) begin
      last_reg <= post_sign_reg;
    end
    if (copy_best_last) begin
      best_reg <= last_reg;
    end else if (copy_best_post) begin
      best_reg <= post_sign_reg;
    end
  end

  assign corr_bits = best_reg[corr_addr*GROUP+:GROUP];

endmodule
