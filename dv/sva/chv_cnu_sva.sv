`include "chv_defs.vh"
`default_nettype none

module chv_cnu_sva #(
    parameter N_MAX     = `CHV_N_MAX,
    parameter M_MAX     = `CHV_M_MAX,
    parameter E_MAX     = `CHV_E_MAX,
    parameter LANES     = `CHV_LANES,
    parameter SNAPSHOTS = `CHV_SNAPSHOTS,
    parameter W_MAX     = `CHV_W_MAX
) (
    input wire logic clk,
    input wire logic rst_n,

    input wire logic pipe_adv_front,
    input wire logic pipe_adv_back,

    input wire logic [                LANES-1:0] de_lane_valid,
    input wire logic [LANES*$clog2(LANES/4)-1:0] de_lane_desc,
    input wire logic [     LANES*`CHV_POS_W-1:0] de_lane_pos,
    input wire logic [              LANES/4-1:0] de_desc_valid,

    input wire logic                                                 rd_valid,
    input wire logic [                            $clog2(W_MAX)-1:0] rd_row,
    input wire logic                                                 rd_zero_r,
    input wire logic                                                 rd_restore,
    input wire logic [LANES+(LANES/4)*(2*`CHV_MAG_W+`CHV_POS_W)-1:0] rd_snap_cs,
    input wire logic [LANES+(LANES/4)*(2*`CHV_MAG_W+`CHV_POS_W)-1:0] rd_cs_used,
    input wire logic [                         LANES*`CHV_MSG_W-1:0] rd_r_old,

    input wire logic                      sc_valid,
    input wire logic [LANES*`CHV_Q_W-1:0] sc_q,

    input wire logic                                                 wb_valid,
    input wire logic [                            $clog2(W_MAX)-1:0] wb_row,
    input wire logic                                                 wb_parity,
    input wire logic [                         LANES*`CHV_MSG_W-1:0] wb_r_new,
    input wire logic [LANES+(LANES/4)*(2*`CHV_MAG_W+`CHV_POS_W)-1:0] wb_cs_old,

    input wire logic                                                 state_wr_en,
    input wire logic [LANES+(LANES/4)*(2*`CHV_MAG_W+`CHV_POS_W)-1:0] state_wr_data
);

  `include "chv_params.vh"

  localparam MSG_W = `CHV_MSG_W;
  localparam MAG_W = `CHV_MAG_W;
  localparam POS_W = `CHV_POS_W;
  localparam Q_W = `CHV_Q_W;
  localparam int Q_LIMIT = `CHV_POST_MAX + `CHV_MSG_MAX;

  // descriptor field layout of chv_cnu
  localparam CS_POS_LSB = 0;
  localparam CS_MIN2_LSB = POS_W;
  localparam CS_MIN1_LSB = POS_W + MAG_W;

  // message of lane i decoded from a check-state row
  function automatic logic [MSG_W-1:0] row_message(logic [CS_ROW_W-1:0] row, int i, logic [DESC_W-1:0] desc,
                                                   logic [POS_W-1:0] pos);
    logic [CS_DESC_W-1:0] field;
    logic [MAG_W-1:0] magnitude;

    field = row[LANES+desc*CS_DESC_W+:CS_DESC_W];
    magnitude = (pos == field[CS_POS_LSB+:POS_W]) ? field[CS_MIN2_LSB+:MAG_W] : field[CS_MIN1_LSB+:MAG_W];
    return row[i] ? -{1'b0, magnitude} : {1'b0, magnitude};
  endfunction

  // own copy of the lane maps, staged as the pipeline advances
  logic [       LANES-1:0] rd_lane_valid;
  logic [LANES*DESC_W-1:0] rd_lane_desc;
  logic [ LANES*POS_W-1:0] rd_lane_pos;
  logic [         CPW-1:0] rd_desc_valid;
  logic [       LANES-1:0] sc_lane_valid;
  logic [LANES*DESC_W-1:0] sc_lane_desc;
  logic [ LANES*POS_W-1:0] sc_lane_pos;
  logic [         CPW-1:0] sc_desc_valid;
  logic [       ROW_W-1:0] sc_row;
  logic [       LANES-1:0] wb_lane_valid;
  logic [LANES*DESC_W-1:0] wb_lane_desc;
  logic [ LANES*POS_W-1:0] wb_lane_pos;
  logic [         CPW-1:0] wb_desc_valid;

  always_ff @(posedge clk) begin
    if (pipe_adv_front) begin
      rd_lane_valid <= de_lane_valid;
      rd_lane_desc  <= de_lane_desc;
      rd_lane_pos   <= de_lane_pos;
      rd_desc_valid <= de_desc_valid;
    end
    if (pipe_adv_back) begin
      sc_lane_valid <= rd_lane_valid;
      sc_lane_desc  <= rd_lane_desc;
      sc_lane_pos   <= rd_lane_pos;
      sc_desc_valid <= rd_desc_valid;
      sc_row        <= rd_row;
      wb_lane_valid <= sc_lane_valid;
      wb_lane_desc  <= sc_lane_desc;
      wb_lane_pos   <= sc_lane_pos;
      wb_desc_valid <= sc_desc_valid;
    end
  end

  // written descriptors
  logic min_order_ok;
  logic pos_in_weight_ok;

  always_comb begin
    min_order_ok     = 1'b1;
    pos_in_weight_ok = 1'b1;
    for (int d = 0; d < CPW; d++) begin
      int weight;
      logic [CS_DESC_W-1:0] field;

      weight = 0;
      for (int i = 0; i < LANES; i++) begin
        if (wb_lane_valid[i] && (wb_lane_desc[i*DESC_W+:DESC_W] == d[DESC_W-1:0])) begin
          weight++;
        end
      end
      field = state_wr_data[LANES+d*CS_DESC_W+:CS_DESC_W];
      if (field[CS_MIN1_LSB+:MAG_W] > field[CS_MIN2_LSB+:MAG_W]) begin
        min_order_ok = 1'b0;
      end
      if (wb_desc_valid[d] && (int'(field[CS_POS_LSB+:POS_W]) >= weight)) begin
        pos_in_weight_ok = 1'b0;
      end
    end
  end

  // r_new and the check state are formed apart, so r_new must decode from the written row
  logic r_new_from_state;

  always_comb begin
    r_new_from_state = 1'b1;
    for (int i = 0; i < LANES; i++) begin
      logic [DESC_W-1:0] desc;
      logic [MSG_W-1:0] message;

      desc = wb_lane_desc[i*DESC_W+:DESC_W];
      message = row_message(state_wr_data, i, desc, wb_lane_pos[i*POS_W+:POS_W]);
      if (wb_lane_valid[i] && wb_desc_valid[desc] && (wb_r_new[i*MSG_W+:MSG_W] !== message)) begin
        r_new_from_state = 1'b0;
      end
    end
  end

  // last r_new written per row
  logic [LANES*MSG_W-1:0] shadow_r     [W_MAX];
  logic [      W_MAX-1:0] shadow_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_known <= '0;
    end else if (state_wr_en) begin
      shadow_known[wb_row] <= 1'b1;
      shadow_r[wb_row]     <= wb_r_new;
    end
  end

  // an RD row can pass its own previous instance in SC only when it has no active lane or is a
  // parity-only row, and then its r_old is unused, so that case is left out. Lanes of invalid
  // descriptors decode don't-care state fields, and their r_old is not compared here or on a restore
  logic                   sc_same_row;
  logic [LANES*MSG_W-1:0] expected_r_old;
  logic                   r_old_match;
  logic                   r_old_zero;
  logic                   sc_q_in_range;

  assign sc_same_row = sc_valid && (sc_row == rd_row);
  assign expected_r_old = (state_wr_en && (wb_row == rd_row)) ? wb_r_new : shadow_r[rd_row];

  always_comb begin
    r_old_match   = 1'b1;
    r_old_zero    = 1'b1;
    sc_q_in_range = 1'b1;
    for (int i = 0; i < LANES; i++) begin
      if (rd_lane_valid[i] && rd_desc_valid[rd_lane_desc[i*DESC_W+:DESC_W]] &&
          (rd_r_old[i*MSG_W+:MSG_W] !== expected_r_old[i*MSG_W+:MSG_W])) begin
        r_old_match = 1'b0;
      end
      if (rd_lane_valid[i] && (rd_r_old[i*MSG_W+:MSG_W] !== '0)) begin
        r_old_zero = 1'b0;
      end
      if (sc_lane_valid[i] && ((int'($signed(
              sc_q[i*Q_W+:Q_W]
          )) > Q_LIMIT) || (int'($signed(
              sc_q[i*Q_W+:Q_W]
          )) < -Q_LIMIT))) begin
        sc_q_in_range = 1'b0;
      end
    end
  end

  // restored r_old decoded from the snapshot row
  logic [LANES*MSG_W-1:0] snap_r_old;
  logic                   r_old_restored;

  always_comb begin
    r_old_restored = 1'b1;
    for (int i = 0; i < LANES; i++) begin
      logic [DESC_W-1:0] desc;

      desc = rd_lane_desc[i*DESC_W+:DESC_W];
      snap_r_old[i*MSG_W+:MSG_W] = row_message(rd_snap_cs, i, desc, rd_lane_pos[i*POS_W+:POS_W]);
      if (rd_lane_valid[i] && rd_desc_valid[desc] &&
          (rd_r_old[i*MSG_W+:MSG_W] !== snap_r_old[i*MSG_W+:MSG_W])) begin
        r_old_restored = 1'b0;
      end
    end
  end

  // check-state row used in RD, carried to WB
  logic [CS_ROW_W-1:0] sc_cs_used;
  logic [CS_ROW_W-1:0] wb_cs_used;
  logic                sc_restore;
  logic                wb_restore;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sc_restore <= 1'b0;
      wb_restore <= 1'b0;
    end else begin
      if (rd_valid && pipe_adv_front) begin
        sc_cs_used <= rd_cs_used;
        sc_restore <= rd_restore;
      end
      if (sc_valid && pipe_adv_back) begin
        wb_cs_used <= sc_cs_used;
        wb_restore <= sc_restore;
      end
    end
  end

  no_write_on_parity :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && wb_parity |-> !state_wr_en);

  write_needs_wb_advance :
  assert property (@(posedge clk) disable iff (!rst_n) state_wr_en |-> wb_valid && pipe_adv_back);

  written_min1n_below_min2n :
  assert property (@(posedge clk) disable iff (!rst_n) state_wr_en |-> min_order_ok);

  written_pos_below_weight :
  assert property (@(posedge clk) disable iff (!rst_n) state_wr_en |-> pos_in_weight_ok);

  r_new_matches_written_row :
  assert property (@(posedge clk) disable iff (!rst_n) state_wr_en |-> r_new_from_state);

  sc_q_within_posterior_and_message :
  assert property (@(posedge clk) disable iff (!rst_n) sc_valid |-> sc_q_in_range);

  r_old_zero_in_first_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && pipe_adv_front && rd_zero_r |-> r_old_zero);

  r_old_is_last_r_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && pipe_adv_front && !rd_zero_r && !rd_restore && !sc_same_row &&
      shadow_known[rd_row] |-> r_old_match);

  r_old_from_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && pipe_adv_front && rd_restore && !rd_zero_r |-> r_old_restored);

  row_used_is_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && rd_restore && !rd_zero_r |-> rd_cs_used === rd_snap_cs);

  cs_old_carried_to_wb :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> wb_cs_old === wb_cs_used);

  no_restore_on_parity :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && wb_parity |-> !wb_restore);

  same_row_forward_cover :
  cover property (@(posedge clk) disable iff (!rst_n)
      rd_valid && pipe_adv_front && !rd_zero_r && state_wr_en && (wb_row == rd_row));

  restore_cover :
  cover property (@(posedge clk) disable iff (!rst_n)
      rd_valid && pipe_adv_front && rd_restore && !rd_zero_r);

endmodule

bind chv_cnu chv_cnu_sva #(
    .N_MAX    (N_MAX),
    .M_MAX    (M_MAX),
    .E_MAX    (E_MAX),
    .LANES    (LANES),
    .SNAPSHOTS(SNAPSHOTS),
    .W_MAX    (W_MAX)
) u_cnu_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .pipe_adv_front(pipe_adv_front),
    .pipe_adv_back (pipe_adv_back),
    .de_lane_valid (de_lane_valid),
    .de_lane_desc  (de_lane_desc),
    .de_lane_pos   (de_lane_pos),
    .de_desc_valid (de_desc_valid),
    .rd_valid      (rd_valid),
    .rd_row        (rd_row),
    .rd_zero_r     (rd_zero_r),
    .rd_restore    (rd_restore),
    .rd_snap_cs    (rd_snap_cs),
    .rd_cs_used    (rd_cs_used),
    .rd_r_old      (rd_r_old),
    .sc_valid      (sc_valid),
    .sc_q          (sc_q),
    .wb_valid      (wb_valid),
    .wb_row        (wb_row),
    .wb_parity     (wb_parity),
    .wb_r_new      (wb_r_new),
    .wb_cs_old     (wb_cs_old),
    .state_wr_en   (state_wr_en),
    .state_wr_data (state_wr_data)
);

`default_nettype wire
