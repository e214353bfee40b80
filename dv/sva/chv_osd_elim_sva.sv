`default_nettype none
`include "chv_osd_defs.vh"

module chv_osd_elim_sva (
    input wire clk,
    input wire rst_n,

    input wire                      build_start,
    input wire                      core_abort,
    input wire                      clear_done,
    input wire                      elim_done,
    input wire [               1:0] elim_outcome,
    input wire [  `CHV_OSD_C_W-1:0] list_count,
    input wire [  `CHV_OSD_C_W-1:0] cols_used,
    input wire [  `CHV_OSD_R_W-1:0] rows_used,
    input wire [  `CHV_OSD_C_W-1:0] rank,
    input wire [`CHV_OSD_R_MAX-1:0] row_pivot,
    input wire [`CHV_OSD_C_MAX-1:0] col_pivot_reg,
    input wire [`CHV_OSD_R_MAX-1:0] pivot_hot,
    input wire                      applying,
    input wire                      clearing,
    input wire                      building,
    input wire                      map_en,
    input wire                      map_we,
    input wire                      elim_ptr_rd_en,
    input wire                      elim_chk_rd_en,
    input wire                      cs_rotate,
    input wire                      final_rotate,
    input wire [              15:0] ptr_rd_start,
    input wire [              15:0] ptr_rd_end,
    input wire                      overflow,
    input wire [               3:0] state_reg
);

  localparam R_MAX = `CHV_OSD_R_MAX;
  localparam C_MAX = `CHV_OSD_C_MAX;
  localparam MAP_WORDS = `CHV_OSD_MAP_WORDS;
  localparam [3:0] ELIM_IDLE = 4'd1;

  // cycles since reset, saturating past the map clear
  int unsigned cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else if (cycle <= MAP_WORDS) begin
      cycle <= cycle + 1;
    end
  end

  // columns of the current list, held from the build start
  logic [`CHV_OSD_C_W-1:0] list_held;

  always_ff @(posedge clk) begin
    if (build_start) begin
      list_held <= list_count;
    end
  end

  // map clear
  clear_ends_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) clear_done == (cycle >= MAP_WORDS));

  clear_writes_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) clearing |-> map_en && map_we);

  build_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) build_start |-> clear_done);

  no_reads_outside_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      elim_ptr_rd_en || elim_chk_rd_en |-> building);

  // rows and columns used
  rows_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rows_used <= R_MAX);

  columns_within_list :
  assert property (@(posedge clk) disable iff (!rst_n) elim_done |-> cols_used <= list_held);

  columns_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) cols_used <= C_MAX);

  // pivots
  one_pivot_per_column :
  assert property (@(posedge clk) disable iff (!rst_n) applying |-> $onehot0(pivot_hot));

  one_pivot_per_row :
  assert property (@(posedge clk) disable iff (!rst_n) applying |-> (pivot_hot & row_pivot) == '0);

  rank_counts_row_pivots :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rank) == $countones(row_pivot));

  rank_counts_column_pivots :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rank) == $countones(col_pivot_reg));

  rank_within_columns :
  assert property (@(posedge clk) disable iff (!rst_n) elim_done |-> rank <= cols_used);

  outcome_known :
  assert property (@(posedge clk) disable iff (!rst_n) elim_done |-> elim_outcome != 2'd3);

  // rotation ownership
  one_rotation_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(cs_rotate && final_rotate));

  rotation_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_rotate || final_rotate |-> state_reg == ELIM_IDLE);

  // build and elimination bound, from the cycle after build_start through elim_done
  localparam [3:0] ELIM_COVER = 4'd4;

  wire [15:0] ptr_weight = ptr_rd_end - ptr_rd_start;
  wire [15:0] ptr_words = (ptr_weight == 16'd0) ? 16'd0 :
      ((ptr_rd_end - 16'd1) >> 2) - (ptr_rd_start >> 2) + 16'd1;

  logic ptr_arrival;
  logic bounded;
  logic [3:0] state_before;
  int build_cycles;
  int build_budget;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr_arrival <= 1'b0;
      bounded <= 1'b0;
      state_before <= state_reg;
    end else begin
      ptr_arrival <= elim_ptr_rd_en;
      state_before <= state_reg;
      if (build_start) begin
        bounded <= 1'b1;
        build_cycles <= 0;
        build_budget <= `CHV_OSD_BOUND_BUILD;
      end else if (elim_done || core_abort) begin
        bounded <= 1'b0;
      end else if (bounded) begin
        build_cycles <= build_cycles + 1;
        if (ptr_arrival) begin
          build_budget <= build_budget + 2 * int'(ptr_weight) + int'(ptr_words) + 2;
        end
        if (overflow) begin
          build_budget <= build_budget + `CHV_OSD_COL_WEIGHT_MAX;
        end
        if (state_before == ELIM_COVER && state_reg != ELIM_COVER && state_reg != ELIM_IDLE) begin
          build_budget <= build_budget + 2 * int'(cols_used) + `CHV_OSD_BOUND_ELIM;
        end
      end
    end
  end

  build_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) build_start |-> state_reg == ELIM_IDLE && !bounded);

  done_after_build :
  assert property (@(posedge clk) disable iff (!rst_n) elim_done |-> bounded);

  build_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      bounded && elim_done |-> build_cycles + 1 <= build_budget);

  // the elimination term is added only when the elimination starts, so its largest value is
  // allowed ahead, which still catches a hang before elim_done
  build_in_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      bounded |-> build_cycles + 1 <= build_budget + 2 * C_MAX + `CHV_OSD_BOUND_ELIM);

  no_done_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n) core_abort |=> !elim_done);

endmodule

`default_nettype wire
