`include "chv_osd_defs.vh"

module chv_osd_walk (
    input wire clk,
    input wire rst_n,

    input  wire run,
    input  wire flush,
    input  wire col_valid,
    output wire col_pop,

    input  wire [                                       15:0] ptr_rd_start,
    input  wire [                                       15:0] ptr_rd_end,
    output wire                                               chk_rd_en,
    output wire [                    `CHV_OSD_CHK_WORD_W-1:0] chk_rd_word,
    input  wire [                                       63:0] chk_rd_data,
    output wire [               `CHV_OSD_FIELDS_PER_WORD-1:0] tog_valid,
    output wire [`CHV_OSD_FIELDS_PER_WORD*`CHV_OSD_CHK_W-1:0] tog_check,
    output wire                                               idle
);

  localparam CHK_W = `CHV_OSD_CHK_W;
  localparam EDGES = `CHV_OSD_FIELDS_PER_WORD;
  localparam CHK_WORD_W = `CHV_OSD_CHK_WORD_W;

  integer field;

  // pointer stage
  reg [1:0] span_count_reg;
  reg ptr_wait_reg;
  wire span_pop;

  wire [2:0] span_room = {1'b0, span_count_reg} + {2'b00, ptr_wait_reg} - {2'b00, span_pop};
  assign col_pop = run && col_valid && (span_room < 3'd2);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ptr_wait_reg <= 1'b0;
    end else begin
      ptr_wait_reg <= col_pop;
    end
  end

  // span fifo
  reg [15:0] span_start_reg[0:1];
  reg [15:0] span_end_reg[0:1];
  reg span_rd_reg;
  reg span_wr_reg;
  wire span_push = ptr_wait_reg && run;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      span_count_reg <= 2'd0;
      span_rd_reg    <= 1'b0;
      span_wr_reg    <= 1'b0;
    end else begin
      span_count_reg <= span_count_reg + {1'b0, span_push} - {1'b0, span_pop};
      if (span_push) begin
        span_wr_reg <= !span_wr_reg;
      end
      if (span_pop) begin
        span_rd_reg <= !span_rd_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (span_push) begin
      span_start_reg[span_wr_reg] <= ptr_rd_start;
      span_end_reg[span_wr_reg]   <= ptr_rd_end;
    end
  end

  // word stage, a word held from the previous column is not read again
  reg col_active_reg;
  reg [CHK_WORD_W-1:0] word_cur_reg;
  reg [CHK_WORD_W-1:0] word_first_reg;
  reg [CHK_WORD_W-1:0] word_last_reg;
  reg [1:0] edge_low_reg;
  reg [1:0] edge_high_reg;
  reg held_valid_reg;
  reg [CHK_WORD_W-1:0] held_word_reg;

  wire [15:0] pop_start = span_start_reg[span_rd_reg];
  wire [15:0] pop_end = span_end_reg[span_rd_reg];
  wire [15:0] pop_end_less = pop_end - 1'b1;
  wire pop_empty = (pop_end == pop_start);
  wire [CHK_WORD_W-1:0] pop_first = pop_start[CHK_WORD_W+1:2];
  wire [CHK_WORD_W-1:0] pop_last = pop_end_less[CHK_WORD_W+1:2];
  wire pop_reuse = held_valid_reg && (held_word_reg == pop_first);
  wire unused_bits = ^{pop_start[15:CHK_WORD_W+2], pop_end_less[15:CHK_WORD_W+2]};

  assign span_pop = run && !col_active_reg && (span_count_reg != 2'd0);

  wire word_issue = run && col_active_reg;
  wire word_is_first = (word_cur_reg == word_first_reg);
  wire word_is_last = (word_cur_reg == word_last_reg);

  // edge lanes of a word, low and high ends of the span
  function [EDGES-1:0] edge_mask;
    input is_first;
    input is_last;
    input [1:0] low;
    input [1:0] high;
    integer i;
    begin
      for (i = 0; i < EDGES; i = i + 1) begin
        edge_mask[i] = (!is_first || i >= low) && (!is_last || i <= high);
      end
    end
  endfunction

  reg apply_valid_reg;
  reg [EDGES-1:0] apply_mask_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      col_active_reg  <= 1'b0;
      held_valid_reg  <= 1'b0;
      apply_valid_reg <= 1'b0;
    end else begin
      apply_valid_reg <= 1'b0;
      if (span_pop && !pop_empty) begin
        edge_low_reg   <= pop_start[1:0];
        edge_high_reg  <= pop_end_less[1:0];
        word_first_reg <= pop_first;
        word_last_reg  <= pop_last;
        if (pop_reuse) begin
          apply_valid_reg <= 1'b1;
          apply_mask_reg <= edge_mask(
              1'b1, pop_first == pop_last, pop_start[1:0], pop_end_less[1:0]
          );
          col_active_reg <= (pop_first != pop_last);
          word_cur_reg <= pop_first + 1'b1;
        end else begin
          col_active_reg <= 1'b1;
          word_cur_reg   <= pop_first;
        end
      end else if (word_issue) begin
        apply_valid_reg <= 1'b1;
        apply_mask_reg  <= edge_mask(word_is_first, word_is_last, edge_low_reg, edge_high_reg);
        held_valid_reg  <= 1'b1;
        held_word_reg   <= word_cur_reg;
        word_cur_reg    <= word_cur_reg + 1'b1;
        col_active_reg  <= !word_is_last;
      end
    end
  end

  assign chk_rd_en   = word_issue;
  assign chk_rd_word = word_cur_reg;

  // checks of the applied word
  reg [EDGES-1:0] tog_valid_reg;
  reg [EDGES*CHK_W-1:0] tog_check_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tog_valid_reg <= {EDGES{1'b0}};
    end else begin
      tog_valid_reg <= apply_valid_reg ? apply_mask_reg : {EDGES{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (field = 0; field < EDGES; field = field + 1) begin
      tog_check_reg[field*CHK_W+:CHK_W] <= chk_rd_data[field*16+:CHK_W];
    end
  end

  wire unused_chk = ^{chk_rd_data[15:CHK_W], chk_rd_data[31:16+CHK_W], chk_rd_data[47:32+CHK_W],
      chk_rd_data[63:48+CHK_W]};

  assign tog_valid = tog_valid_reg;
  assign tog_check = tog_check_reg;
  assign idle = !ptr_wait_reg && (span_count_reg == 2'd0) && !col_active_reg && !apply_valid_reg &&
      !(|tog_valid_reg);

endmodule
