`include "chv_osd_defs.vh"

module chv_osd_elim (
    input wire clk,
    input wire rst_n,

    // job flow
    input  wire                      build_start,
    input  wire                      core_abort,
    output wire                      clear_done,
    output wire                      elim_done,
    output wire [               1:0] elim_outcome,
    input  wire [  `CHV_OSD_C_W-1:0] list_count,
    input  wire [`CHV_OSD_M_MAX-1:0] residual,

    // list port a
    output wire [`CHV_OSD_COL_W-1:0] list_a_index,
    input  wire [`CHV_OSD_VAR_W-1:0] list_a_var,
    input  wire [`CHV_OSD_REL_W-1:0] list_a_rel,

    // column reads
    output wire                           elim_ptr_rd_en,
    output wire [     `CHV_OSD_VAR_W-1:0] elim_ptr_rd_col,
    output wire                           elim_chk_rd_en,
    output wire [`CHV_OSD_CHK_WORD_W-1:0] elim_chk_rd_word,
    input  wire [                   15:0] ptr_rd_start,
    input  wire [                   15:0] ptr_rd_end,
    input  wire [                   63:0] chk_rd_data,

    // results and rotation
    output wire [                 `CHV_OSD_C_W-1:0] cols_used,
    output wire [                 `CHV_OSD_R_W-1:0] rows_used,
    output wire [                 `CHV_OSD_C_W-1:0] rank,
    output wire [               `CHV_OSD_R_MAX-1:0] col_bits,
    output wire                                     col_pivot,
    output wire [               `CHV_OSD_R_MAX-1:0] aug_bits,
    output wire [               `CHV_OSD_R_MAX-1:0] row_pivot,
    output wire [`CHV_OSD_R_MAX*`CHV_OSD_REL_W-1:0] row_rel,
    input  wire                                     cs_rotate,
    input  wire                                     final_rotate
);

  localparam M_MAX = `CHV_OSD_M_MAX;
  localparam C_MAX = `CHV_OSD_C_MAX;
  localparam R_MAX = `CHV_OSD_R_MAX;
  localparam C_W = `CHV_OSD_C_W;
  localparam R_W = `CHV_OSD_R_W;
  localparam COL_W = `CHV_OSD_COL_W;
  localparam ROW_W = `CHV_OSD_ROW_W;
  localparam CHK_W = `CHV_OSD_CHK_W;
  localparam E_W = `CHV_OSD_E_W;
  localparam REL_W = `CHV_OSD_REL_W;
  localparam WORD_W = `CHV_OSD_CHK_WORD_W;
  localparam MAP_WORDS = `CHV_OSD_MAP_WORDS;
  localparam MAP_WORD_W = `CHV_OSD_MAP_WORD_W;
  localparam FIELD_W = `CHV_OSD_FIELD_W;
  localparam FIELDS = `CHV_OSD_FIELDS_PER_WORD;
  localparam GROUPS = `CHV_OSD_GROUPS;
  localparam GROUP_ROWS = `CHV_OSD_GROUP_ROWS;
  localparam COVER_PARTS = 32;
  localparam COVER_SPAN = M_MAX / COVER_PARTS;
  localparam CONSIST_PARTS = 16;
  localparam CONSIST_SPAN = R_MAX / CONSIST_PARTS;

  localparam [3:0] ELIM_CLEAR_MAP = 4'd0;
  localparam [3:0] ELIM_IDLE = 4'd1;
  localparam [3:0] ELIM_BUILD = 4'd2;
  localparam [3:0] ELIM_ROLLBACK = 4'd3;
  localparam [3:0] ELIM_COVER = 4'd4;
  localparam [3:0] ELIM_SEARCH = 4'd5;
  localparam [3:0] ELIM_APPLY = 4'd6;
  localparam [3:0] ELIM_CONSIST = 4'd7;

  localparam [1:0] BLD_PTR = 2'd0;
  localparam [1:0] BLD_FETCH = 2'd1;
  localparam [1:0] BLD_B0 = 2'd2;
  localparam [1:0] BLD_B1 = 2'd3;

  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg [1:0] build_step_reg;
  reg [1:0] build_step_next;
  reg [MAP_WORD_W-1:0] clear_addr_reg;
  reg clear_done_reg;

  reg [C_W-1:0] column_reg;
  reg [C_W-1:0] column_next;
  reg [C_W-1:0] cols_used_reg;
  reg [R_W-1:0] rows_used_reg;
  reg [R_W-1:0] rows_used_next;
  reg [R_W-1:0] col_rows_reg;
  reg [C_W-1:0] rank_reg;
  reg [1:0] wait_reg;
  reg elim_done_reg;
  reg [1:0] outcome_reg;

  // column walk
  reg [E_W-1:0] edge_start_reg;
  reg [E_W-1:0] edge_end_reg;
  reg [WORD_W-1:0] word_addr_reg;
  reg [WORD_W-1:0] last_word_reg;
  reg [63:0] word_reg;
  reg word_fresh_reg;
  reg [FIELDS-1:0] pending_reg;
  reg [CHK_W-1:0] check_reg;
  reg check_res_reg;

  // array and row data
  reg [C_MAX-1:0] array_reg[0:R_MAX-1];
  reg [R_MAX-1:0] aug_reg;
  reg [R_MAX-1:0] row_pivot_reg;
  reg [C_MAX-1:0] col_pivot_reg;
  reg [REL_W-1:0] row_rel_reg[0:R_MAX-1];
  reg [CHK_W-1:0] row_check_reg[0:R_MAX-1];
  reg [M_MAX-1:0] covered_reg;
  reg set_reg;
  reg [R_MAX-1:0] set_row_reg;
  reg [C_MAX-1:0] set_col_reg;

  // pivot search
  reg [R_MAX-1:0] group_hit_reg;
  reg [GROUPS-1:0] group_any_reg;
  reg [REL_W-1:0] pivot_rel_reg;

  // registered reductions
  reg [COVER_PARTS-1:0] cover_part_reg;
  reg cover_any_reg;
  reg [CONSIST_PARTS-1:0] consist_part_reg;
  reg consist_any_reg;

  // map port
  wire map_en;
  wire map_we;
  wire [MAP_WORD_W-1:0] map_addr;
  wire [63:0] map_wdata;
  wire [63:0] map_wmask;
  wire [63:0] map_rdata;

  wire building = (state_reg == ELIM_BUILD);
  wire clearing = (state_reg == ELIM_CLEAR_MAP);
  wire rotate = (state_reg == ELIM_IDLE) & (cs_rotate | final_rotate);

  // map clear after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_addr_reg <= {MAP_WORD_W{1'b0}};
      clear_done_reg <= 1'b0;
    end else if (clearing) begin
      clear_addr_reg <= clear_addr_reg + 1'b1;
      if (clear_addr_reg == {MAP_WORD_W{1'b1}}) begin
        clear_done_reg <= 1'b1;
      end
    end
  end

  // pointer data and lane mask of a word
  wire [E_W-1:0] ptr_start = ptr_rd_start[E_W-1:0];
  wire [E_W-1:0] ptr_end = ptr_rd_end[E_W-1:0];
  wire [E_W-1:0] ptr_last = ptr_end - 1'b1;
  wire column_empty = (ptr_start == ptr_end);
  wire more_words = (word_addr_reg != last_word_reg);
  wire [WORD_W-1:0] fetch_addr = (build_step_reg == BLD_FETCH) ?
      ptr_start[E_W-2:2] : word_addr_reg + 1'b1;
  wire [E_W-1:0] fetch_start = (build_step_reg == BLD_FETCH) ? ptr_start : edge_start_reg;
  wire [E_W-1:0] fetch_end = (build_step_reg == BLD_FETCH) ? ptr_end : edge_end_reg;

  reg [FIELDS-1:0] fetch_lanes;
  integer lane;

  always @* begin
    for (lane = 0; lane < FIELDS; lane = lane + 1) begin
      fetch_lanes[lane] = ({1'b0, fetch_addr, lane[1:0]} >= fetch_start) &&
                          ({1'b0, fetch_addr, lane[1:0]} < fetch_end);
    end
  end

  // check of the lowest pending lane
  wire [63:0] word = word_fresh_reg ? chk_rd_data : word_reg;
  reg [CHK_W-1:0] lane_check;
  reg [FIELDS-1:0] lane_first;
  reg lane_seen;

  always @* begin
    lane_check = {CHK_W{1'b0}};
    lane_first = {FIELDS{1'b0}};
    lane_seen  = 1'b0;
    for (lane = 0; lane < FIELDS; lane = lane + 1) begin
      if (pending_reg[lane] && !lane_seen) begin
        lane_check = word[lane*FIELD_W+:CHK_W];
        lane_first[lane] = 1'b1;
        lane_seen = 1'b1;
      end
    end
  end

  wire [FIELDS-1:0] pending_left = pending_reg & ~lane_first;

  // sparse map entry of the check
  wire [ROW_W-1:0] map_entry = map_rdata[check_reg[2:0]*8+:ROW_W];
  wire entry_valid = ({1'b0, map_entry} < rows_used_reg) && (row_check_reg[map_entry] == check_reg);
  wire rows_full = (rows_used_reg == R_MAX);
  wire [ROW_W-1:0] new_row = rows_used_reg[ROW_W-1:0];
  wire check_step = building & (build_step_reg == BLD_B1);
  wire new_row_take = check_step & ~entry_valid & ~rows_full;
  wire overflow = check_step & ~entry_valid & rows_full;
  wire column_end = (check_step & ~overflow & (pending_reg == {FIELDS{1'b0}}) & ~more_words) |
                    (building & (build_step_reg == BLD_FETCH) & column_empty);
  wire word_fetch = (building & (build_step_reg == BLD_FETCH) & ~column_empty) |
                    (check_step & ~overflow & (pending_reg == {FIELDS{1'b0}}) & more_words);
  wire last_column = (column_reg + 1'b1 == list_count);

  // rollback row
  wire [R_W-1:0] rollback_row = rows_used_reg - 1'b1;
  wire rollback_busy = (state_reg == ELIM_ROLLBACK) & (rows_used_reg != col_rows_reg);

  // map port
  assign map_en = clearing | (building & (build_step_reg == BLD_B0)) | new_row_take;
  assign map_we = clearing | new_row_take;
  assign map_addr = clearing ? clear_addr_reg :
                    (build_step_reg == BLD_B0) ? lane_check[CHK_W-1:3] : check_reg[CHK_W-1:3];
  wire [7:0] new_row_byte;

  generate
    if (ROW_W < 8) begin : g_row_pad
      assign new_row_byte = {{(8 - ROW_W) {1'b0}}, new_row};
    end else begin : g_row_full
      assign new_row_byte = new_row;
    end
  endgenerate

  assign map_wdata = clearing ? 64'd0 : {8{new_row_byte}};
  assign map_wmask = clearing ? {64{1'b1}} : ({56'd0, 8'hFF} << (check_reg[2:0] * 8));

  chv_ram_1p #(
      .DEPTH (MAP_WORDS),
      .WIDTH (64),
      .ADDR_W(MAP_WORD_W)
  ) u_map (
      .clk  (clk),
      .en   (map_en),
      .we   (map_we),
      .addr (map_addr),
      .wdata(map_wdata),
      .wmask(map_wmask),
      .rdata(map_rdata)
  );

  // column reads
  assign list_a_index = column_reg[COL_W-1:0];
  assign elim_ptr_rd_en = building & (build_step_reg == BLD_PTR);
  assign elim_ptr_rd_col = list_a_var;
  assign elim_chk_rd_en = word_fetch;
  assign elim_chk_rd_word = fetch_addr;

  // pivot choice
  reg [R_MAX-1:0] row_live;
  reg [R_MAX-1:0] search_hit;
  reg [GROUPS-1:0] group_first;
  reg [R_MAX-1:0] pivot_hot;
  reg [C_MAX-1:0] pivot_row;
  reg pivot_aug;
  reg search_seen;
  reg group_seen;
  integer row;
  integer group;
  integer position;

  always @* begin
    for (row = 0; row < R_MAX; row = row + 1) begin
      row_live[row] = (row < rows_used_reg);
    end
    for (group = 0; group < GROUPS; group = group + 1) begin
      search_seen = 1'b0;
      for (row = group * GROUP_ROWS; row < (group + 1) * GROUP_ROWS; row = row + 1) begin
        search_hit[row] = row_live[row] & ~row_pivot_reg[row] & array_reg[row][0] & ~search_seen;
        search_seen = search_seen | search_hit[row];
      end
    end
  end

  always @* begin
    group_seen = 1'b0;
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_first[group] = group_any_reg[group] & ~group_seen;
      group_seen = group_seen | group_any_reg[group];
    end
    pivot_row = {C_MAX{1'b0}};
    pivot_aug = 1'b0;
    for (row = 0; row < R_MAX; row = row + 1) begin
      pivot_hot[row] = group_hit_reg[row] & group_first[row/GROUP_ROWS];
      pivot_row = pivot_row | ({C_MAX{pivot_hot[row]}} & array_reg[row]);
      pivot_aug = pivot_aug | (pivot_hot[row] & aug_reg[row]);
    end
  end

  wire pivot_found = |group_any_reg;
  wire applying = (state_reg == ELIM_APPLY);

  // control
  always @* begin
    state_next = state_reg;
    build_step_next = build_step_reg;
    column_next = column_reg;
    case (state_reg)
      ELIM_CLEAR_MAP: begin
        if (clear_addr_reg == {MAP_WORD_W{1'b1}}) begin
          state_next = ELIM_IDLE;
        end
      end
      ELIM_BUILD: begin
        case (build_step_reg)
          BLD_PTR: build_step_next = BLD_FETCH;
          BLD_B0:  build_step_next = BLD_B1;
          default: build_step_next = BLD_B0;
        endcase
        if (overflow) begin
          state_next = ELIM_ROLLBACK;
        end else if (column_end) begin
          column_next = column_reg + 1'b1;
          build_step_next = BLD_PTR;
          if (last_column) begin
            state_next = ELIM_COVER;
          end
        end else if (check_step && pending_reg != {FIELDS{1'b0}}) begin
          build_step_next = BLD_B0;
        end
      end
      ELIM_ROLLBACK: begin
        if (!rollback_busy) begin
          state_next = ELIM_COVER;
        end
      end
      ELIM_COVER: begin
        if (wait_reg == 2'd2) begin
          column_next = {C_W{1'b0}};
          if (cover_any_reg) begin
            state_next = ELIM_IDLE;
          end else if (cols_used_reg == {C_W{1'b0}}) begin
            state_next = ELIM_CONSIST;
          end else begin
            state_next = ELIM_SEARCH;
          end
        end
      end
      ELIM_SEARCH: state_next = ELIM_APPLY;
      ELIM_APPLY: begin
        column_next = column_reg + 1'b1;
        if (column_next == cols_used_reg) begin
          state_next = ELIM_CONSIST;
        end else begin
          state_next = ELIM_SEARCH;
        end
      end
      ELIM_CONSIST: begin
        if (wait_reg == 2'd2) begin
          state_next = ELIM_IDLE;
        end
      end
      default: ;
    endcase
    if (build_start) begin
      state_next = ELIM_BUILD;
      build_step_next = BLD_PTR;
      column_next = {C_W{1'b0}};
      if (list_count == {C_W{1'b0}}) begin
        state_next = ELIM_COVER;
      end
    end
    if (core_abort && !clearing) begin
      state_next = ELIM_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ELIM_CLEAR_MAP;
      build_step_reg <= BLD_PTR;
      column_reg <= {C_W{1'b0}};
      wait_reg <= 2'd0;
    end else begin
      state_reg <= state_next;
      build_step_reg <= build_step_next;
      column_reg <= column_next;
      if (state_next != state_reg) begin
        wait_reg <= 2'd0;
      end else if (wait_reg != 2'd3) begin
        wait_reg <= wait_reg + 1'b1;
      end
    end
  end

  // rows and columns used, rank
  always @* begin
    rows_used_next = rows_used_reg;
    if (build_start) begin
      rows_used_next = {R_W{1'b0}};
    end else if (new_row_take) begin
      rows_used_next = rows_used_reg + 1'b1;
    end else if (rollback_busy) begin
      rows_used_next = rollback_row;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rows_used_reg <= {R_W{1'b0}};
      col_rows_reg <= {R_W{1'b0}};
      cols_used_reg <= {C_W{1'b0}};
      rank_reg <= {C_W{1'b0}};
    end else begin
      rows_used_reg <= rows_used_next;
      if (build_start || column_end) begin
        col_rows_reg <= rows_used_next;
      end
      if (build_start) begin
        cols_used_reg <= {C_W{1'b0}};
      end else if (column_end) begin
        cols_used_reg <= column_next;
      end
      if (build_start) begin
        rank_reg <= {C_W{1'b0}};
      end else if (applying && pivot_found) begin
        rank_reg <= rank_reg + 1'b1;
      end
    end
  end

  // column walk
  always @(posedge clk) begin
    if (!rst_n) begin
      word_fresh_reg <= 1'b0;
      pending_reg <= {FIELDS{1'b0}};
    end else if (building) begin
      if (build_step_reg == BLD_FETCH) begin
        edge_start_reg <= ptr_start;
        edge_end_reg   <= ptr_end;
        last_word_reg  <= ptr_last[E_W-2:2];
      end
      if (word_fetch) begin
        word_addr_reg <= fetch_addr;
        pending_reg <= fetch_lanes;
        word_fresh_reg <= 1'b1;
      end
      if (build_step_reg == BLD_B0) begin
        word_reg <= word;
        word_fresh_reg <= 1'b0;
        pending_reg <= pending_left;
        check_reg <= lane_check;
        check_res_reg <= residual[lane_check];
      end
    end
  end

  // array bit of each check, a cycle after its row is known
  always @(posedge clk) begin
    if (!rst_n) begin
      set_reg <= 1'b0;
    end else begin
      set_reg <= check_step & ~overflow;
    end
  end

  always @(posedge clk) begin
    if (check_step) begin
      for (row = 0; row < R_MAX; row = row + 1) begin
        set_row_reg[row] <= entry_valid ? (map_entry == row[ROW_W-1:0]) : (new_row == row[ROW_W-1:0]);
      end
      for (position = 0; position < C_MAX; position = position + 1) begin
        set_col_reg[position] <= (column_reg[COL_W-1:0] == position[COL_W-1:0]);
      end
    end
  end

  // row data of new rows
  always @(posedge clk) begin
    for (row = 0; row < R_MAX; row = row + 1) begin
      if (new_row_take && new_row == row[ROW_W-1:0]) begin
        row_check_reg[row] <= check_reg;
      end
    end
  end

  // covered flags
  wire [CHK_W-1:0] rollback_check = row_check_reg[rollback_row[ROW_W-1:0]];
  integer check;

  always @(posedge clk) begin
    for (check = 0; check < M_MAX; check = check + 1) begin
      if (build_start) begin
        covered_reg[check] <= 1'b0;
      end else if (new_row_take && check_reg == check[CHK_W-1:0]) begin
        covered_reg[check] <= 1'b1;
      end else if (rollback_busy && rollback_check == check[CHK_W-1:0]) begin
        covered_reg[check] <= 1'b0;
      end
    end
  end

  // pivot search, first cycle of a step
  always @(posedge clk) begin
    if (state_reg == ELIM_SEARCH) begin
      group_hit_reg <= search_hit;
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_any_reg[group] <= |search_hit[group*GROUP_ROWS+:GROUP_ROWS];
      end
      pivot_rel_reg <= list_a_rel;
    end
  end

  // array, augmented column and pivot flags
  genvar g;

  generate
    for (g = 0; g < R_MAX; g = g + 1) begin : g_row
      localparam [ROW_W-1:0] ROW = g;
      wire hit = array_reg[g][0] & ~pivot_hot[g];
      wire [C_MAX-1:0] row_sum = array_reg[g] ^ ({C_MAX{hit}} & pivot_row);

      always @(posedge clk) begin
        if (build_start) begin
          array_reg[g] <= {C_MAX{1'b0}};
          aug_reg[g]   <= 1'b0;
        end else if (applying) begin
          array_reg[g] <= {row_sum[0], row_sum[C_MAX-1:1]};
          aug_reg[g]   <= aug_reg[g] ^ (hit & pivot_aug);
        end else if (rotate) begin
          array_reg[g] <= {array_reg[g][0], array_reg[g][C_MAX-1:1]};
        end else begin
          if (set_reg && set_row_reg[g]) begin
            array_reg[g] <= array_reg[g] | set_col_reg;
          end
          if (new_row_take && new_row == ROW) begin
            aug_reg[g] <= check_res_reg;
          end
        end
      end

      always @(posedge clk) begin
        if (applying && pivot_hot[g]) begin
          row_rel_reg[g] <= pivot_rel_reg;
        end
      end

      assign col_bits[g] = array_reg[g][0];
      assign row_rel[g*REL_W+:REL_W] = row_rel_reg[g];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || build_start) begin
      row_pivot_reg <= {R_MAX{1'b0}};
      col_pivot_reg <= {C_MAX{1'b0}};
    end else if (applying) begin
      row_pivot_reg <= row_pivot_reg | pivot_hot;
      col_pivot_reg <= {pivot_found, col_pivot_reg[C_MAX-1:1]};
    end else if (rotate) begin
      col_pivot_reg <= {col_pivot_reg[0], col_pivot_reg[C_MAX-1:1]};
    end
  end

  // covered and consistency reductions, two registered levels
  wire [M_MAX-1:0] uncovered = residual & ~covered_reg;
  wire [R_MAX-1:0] unsolved = ~row_pivot_reg & aug_reg & row_live;
  integer part;

  always @(posedge clk) begin
    for (part = 0; part < COVER_PARTS; part = part + 1) begin
      cover_part_reg[part] <= |uncovered[part*COVER_SPAN+:COVER_SPAN];
    end
    for (part = 0; part < CONSIST_PARTS; part = part + 1) begin
      consist_part_reg[part] <= |unsolved[part*CONSIST_SPAN+:CONSIST_SPAN];
    end
    cover_any_reg   <= |cover_part_reg;
    consist_any_reg <= |consist_part_reg;
  end

  // done pulse and outcome
  always @(posedge clk) begin
    if (!rst_n) begin
      elim_done_reg <= 1'b0;
      outcome_reg   <= `CHV_OSD_ELIM_CONSISTENT;
    end else begin
      elim_done_reg <= 1'b0;
      if (build_start) begin
        outcome_reg <= `CHV_OSD_ELIM_CONSISTENT;
      end
      if (!core_abort && wait_reg == 2'd2) begin
        if (state_reg == ELIM_COVER && cover_any_reg) begin
          elim_done_reg <= 1'b1;
          outcome_reg   <= `CHV_OSD_ELIM_UNCOVERED;
        end else if (state_reg == ELIM_CONSIST) begin
          elim_done_reg <= 1'b1;
          outcome_reg   <= consist_any_reg ? `CHV_OSD_ELIM_UNSOLVABLE : `CHV_OSD_ELIM_CONSISTENT;
        end
      end
    end
  end

  // outputs
  wire unused_bits = ^{ptr_rd_start[15:E_W], ptr_rd_end[15:E_W], ptr_last[E_W-1], ptr_last[1:0]};

  assign clear_done = clear_done_reg;
  assign elim_done = elim_done_reg;
  assign elim_outcome = outcome_reg;
  assign cols_used = cols_used_reg;
  assign rows_used = rows_used_reg;
  assign rank = rank_reg;
  assign col_pivot = col_pivot_reg[0];
  assign aug_bits = aug_reg;
  assign row_pivot = row_pivot_reg;

endmodule
