`include "chv_defs.vh"
`default_nettype none

module chv_vnu_sva #(
    parameter N_MAX = 4096,
    parameter LANES = 64
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           pipe_adv_front,
    input wire                           pipe_adv_back,
    input wire                           rd_stall,
    input wire                           rd_valid,
    input wire                           rd_parity,
    input wire                           rd_restore,
    input wire [  LANES*`CHV_POST_W-1:0] rd_snap_post,
    input wire                           rd_force_en,
    input wire [      $clog2(N_MAX)-1:0] force_var,
    input wire [       `CHV_PRIOR_W-1:0] force_prior,
    input wire [   LANES*`CHV_MSG_W-1:0] rd_r_old,
    input wire [  LANES*`CHV_POST_W-1:0] rd_post_base,
    input wire [     LANES*`CHV_Q_W-1:0] rd_q,
    input wire                           sc_valid,
    input wire                           wb_valid,
    input wire                           wb_parity,
    input wire [  LANES*`CHV_POST_W-1:0] wb_post_old,
    input wire                           os_valid,
    input wire                           init_wr_en,
    input wire [$clog2(N_MAX/LANES)-1:0] init_wr_row,
    input wire                           copy_best_post,
    input wire                           copy_best_last,
    input wire [              LANES-1:0] os_offer,
    input wire [LANES*$clog2(N_MAX)-1:0] rd_lane_var,
    input wire [              LANES-1:0] rd_lane_active,
    input wire [              LANES-1:0] rd_lane_first,
    input wire [LANES*$clog2(N_MAX)-1:0] wb_lane_var,
    input wire [              LANES-1:0] wb_lane_active,
    input wire [              LANES-1:0] rd_forward_hit,
    input wire [LANES*$clog2(LANES)-1:0] rd_forward_lane
);

  localparam VAR_W = $clog2(N_MAX);
  localparam BANK_W = $clog2(LANES);
  localparam POST_W = `CHV_POST_W;
  localparam MSG_W = `CHV_MSG_W;
  localparam Q_W = `CHV_Q_W;

  `include "chv_arith.svh"

  // pending bits rebuilt from the lane registers, independent of the design's own flops
  logic [N_MAX-1:0] shadow_pending;
  logic [N_MAX-1:0] wb_writes;
  logic             wb_write;
  logic             rd_advance;
  logic             rd_hazard;
  logic             wb_unowned;
  logic             rd_bank_clash;
  logic             wb_bank_clash;

  assign wb_write   = pipe_adv_back & wb_valid & ~wb_parity;
  assign rd_advance = pipe_adv_front & rd_valid & ~rd_parity;

  always_comb begin
    logic [LANES-1:0] rd_banks;
    logic [LANES-1:0] wb_banks;

    wb_writes = '0;
    wb_unowned = 1'b0;
    rd_hazard = 1'b0;
    rd_bank_clash = 1'b0;
    wb_bank_clash = 1'b0;
    rd_banks = '0;
    wb_banks = '0;

    for (int lane = 0; lane < LANES; lane++) begin
      if (wb_lane_active[lane]) begin
        wb_writes[wb_lane_var[lane*VAR_W+:VAR_W]] = wb_write;
        wb_unowned = wb_unowned | ~shadow_pending[wb_lane_var[lane*VAR_W+:VAR_W]];
        wb_bank_clash = wb_bank_clash | wb_banks[wb_lane_var[lane*VAR_W+:BANK_W]];
        wb_banks[wb_lane_var[lane*VAR_W+:BANK_W]] = 1'b1;
      end
    end

    // restored lanes take their posterior from the snapshot and never wait
    for (int lane = 0; lane < LANES; lane++) begin
      if (rd_lane_active[lane]) begin
        rd_hazard = rd_hazard | (shadow_pending[rd_lane_var[lane*VAR_W+:VAR_W]] &
            ~wb_writes[rd_lane_var[lane*VAR_W+:VAR_W]] & ~(rd_restore & rd_lane_first[lane]));
        rd_bank_clash = rd_bank_clash | rd_banks[rd_lane_var[lane*VAR_W+:BANK_W]];
        rd_banks[rd_lane_var[lane*VAR_W+:BANK_W]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_pending <= '0;
    end else if (init_wr_en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        shadow_pending[init_wr_row*LANES+lane] <= 1'b0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (wb_write && wb_lane_active[lane]) begin
          shadow_pending[wb_lane_var[lane*VAR_W+:VAR_W]] <= 1'b0;
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (rd_advance && rd_lane_active[lane]) begin
          shadow_pending[rd_lane_var[lane*VAR_W+:VAR_W]] <= 1'b1;
        end
      end
    end
  end

  // Q from the base posterior by the forcing rule, with sat8 kept
  logic q_ok;
  logic snapshot_ok;

  always_comb begin
    q_ok = 1'b1;
    snapshot_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      int   base;
      int   post;
      int   expected;
      logic first;

      first = rd_lane_active[lane] & rd_lane_first[lane];
      base  = $signed(rd_post_base[lane*POST_W+:POST_W]);
      post  = base;
      if (rd_force_en && first && (rd_lane_var[lane*VAR_W+:VAR_W] == force_var)) begin
        post = chv_forced_post(base, chv_prior_value(force_prior));
      end
      expected = post - $signed(rd_r_old[lane*MSG_W+:MSG_W]);
      if (rd_lane_active[lane] && ($signed(rd_q[lane*Q_W+:Q_W]) != expected)) begin
        q_ok = 1'b0;
      end
      if (rd_restore && first && ((rd_post_base[lane*POST_W+:POST_W] !==
                                   rd_snap_post[lane*POST_W+:POST_W]) ||
                                  ($signed(
              rd_snap_post[lane*POST_W+:POST_W]
          ) == -128))) begin
        snapshot_ok = 1'b0;
      end
    end
  end

  // forward select of each RD lane, found again through the banks of the WB row
  logic forward_ok;
  logic forward_used;

  always_comb begin
    logic [ LANES-1:0] wb_bank_used;
    logic [ VAR_W-1:0] wb_bank_var  [LANES];
    logic [BANK_W-1:0] wb_bank_lane [LANES];

    wb_bank_used = '0;
    forward_ok   = 1'b1;
    forward_used = 1'b0;
    for (int bank = 0; bank < LANES; bank++) begin
      wb_bank_var[bank]  = '0;
      wb_bank_lane[bank] = '0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (wb_lane_active[lane]) begin
        wb_bank_used[wb_lane_var[lane*VAR_W+:BANK_W]] = 1'b1;
        wb_bank_var[wb_lane_var[lane*VAR_W+:BANK_W]]  = wb_lane_var[lane*VAR_W+:VAR_W];
        wb_bank_lane[wb_lane_var[lane*VAR_W+:BANK_W]] = BANK_W'(lane);
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      logic [VAR_W-1:0] v;
      logic             hit;

      v   = rd_lane_var[lane*VAR_W+:VAR_W];
      hit = rd_lane_active[lane] & wb_bank_used[v[BANK_W-1:0]] & (wb_bank_var[v[BANK_W-1:0]] == v);
      if ((rd_forward_hit[lane] !== hit) ||
          (hit && (rd_forward_lane[lane*BANK_W+:BANK_W] !== wb_bank_lane[v[BANK_W-1:0]]))) begin
        forward_ok = 1'b0;
      end
      forward_used = forward_used | hit;
    end
  end

  // base posteriors as read in RD, carried to WB
  logic [LANES*POST_W-1:0] sc_post_base;
  logic [LANES*POST_W-1:0] wb_post_base;
  logic                    post_old_ok;

  always_ff @(posedge clk) begin
    if (pipe_adv_front && rd_valid) begin
      sc_post_base <= rd_post_base;
    end
    if (pipe_adv_back && sc_valid) begin
      wb_post_base <= sc_post_base;
    end
  end

  always_comb begin
    post_old_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (wb_lane_active[lane] &&
          (wb_post_old[lane*POST_W+:POST_W] !== wb_post_base[lane*POST_W+:POST_W])) begin
        post_old_ok = 1'b0;
      end
    end
  end

  property restore_not_on_parity_p;
    @(posedge clk) disable iff (!rst_n) rd_valid && rd_restore |-> !rd_parity;
  endproperty
  restore_not_on_parity_a :
  assert property (restore_not_on_parity_p);

  property force_not_on_parity_p;
    @(posedge clk) disable iff (!rst_n) rd_valid && rd_force_en |-> !rd_parity;
  endproperty
  force_not_on_parity_a :
  assert property (force_not_on_parity_p);

  property restored_from_snapshot_p;
    @(posedge clk) disable iff (!rst_n) rd_valid && rd_restore |-> snapshot_ok;
  endproperty
  restored_from_snapshot_a :
  assert property (restored_from_snapshot_p);

  property q_follows_forcing_p;
    @(posedge clk) disable iff (!rst_n) rd_valid && !rd_parity |-> q_ok;
  endproperty
  q_follows_forcing_a :
  assert property (q_follows_forcing_p);

  property post_old_carried_p;
    @(posedge clk) disable iff (!rst_n) wb_valid |-> post_old_ok;
  endproperty
  post_old_carried_a :
  assert property (post_old_carried_p);

  // pending-bit protocol
  property wb_writes_pending_p;
    @(posedge clk) disable iff (!rst_n) wb_write |-> !wb_unowned;
  endproperty
  wb_writes_pending_a :
  assert property (wb_writes_pending_p);

  property rd_reads_settled_p;
    @(posedge clk) disable iff (!rst_n) rd_advance |-> !rd_hazard;
  endproperty
  rd_reads_settled_a :
  assert property (rd_reads_settled_p);

  property stall_matches_pending_p;
    @(posedge clk) disable iff (!rst_n) rd_stall == (rd_valid & ~rd_parity & rd_hazard);
  endproperty
  stall_matches_pending_a :
  assert property (stall_matches_pending_p);

  property front_waits_for_stall_p;
    @(posedge clk) disable iff (!rst_n) rd_stall |-> !pipe_adv_front;
  endproperty
  front_waits_for_stall_a :
  assert property (front_waits_for_stall_p);

  // RD held in the last cycle while WB moved on
  logic stalled_behind_wb;

  always_ff @(posedge clk) begin
    stalled_behind_wb <= rd_stall & pipe_adv_back;
  end

  // the select registered one cycle ahead fits the rows that RD and WB hold, under every
  // pattern of stalls and holds
  property forward_select_p;
    @(posedge clk) disable iff (!rst_n) rd_valid && wb_valid |-> forward_ok;
  endproperty
  forward_select_a :
  assert property (forward_select_p);

  // bank use of one row
  property rd_banks_distinct_p;
    @(posedge clk) disable iff (!rst_n) rd_valid |-> !rd_bank_clash;
  endproperty
  rd_banks_distinct_a :
  assert property (rd_banks_distinct_p);

  property wb_banks_distinct_p;
    @(posedge clk) disable iff (!rst_n) wb_write |-> !wb_bank_clash;
  endproperty
  wb_banks_distinct_a :
  assert property (wb_banks_distinct_p);

  // initialization, copies and offers
  property init_alone_p;
    @(posedge clk) disable iff (!rst_n) init_wr_en |-> !wb_write && !rd_advance && !os_valid;
  endproperty
  init_alone_a :
  assert property (init_alone_p);

  property one_best_copy_p;
    @(posedge clk) disable iff (!rst_n) copy_best_last |-> !copy_best_post;
  endproperty
  one_best_copy_a :
  assert property (one_best_copy_p);

  property offer_needs_valid_p;
    @(posedge clk) disable iff (!rst_n) (|os_offer) |-> os_valid;
  endproperty
  offer_needs_valid_a :
  assert property (offer_needs_valid_p);

  stall_cover :
  cover property (@(posedge clk) disable iff (!rst_n) rd_stall);

  restore_cover :
  cover property (@(posedge clk) disable iff (!rst_n) rd_advance && rd_restore);

  force_cover :
  cover property (@(posedge clk) disable iff (!rst_n) rd_advance && rd_force_en);

  bypass_cover :
  cover property (@(posedge clk) disable iff (!rst_n) rd_advance && wb_write && (|wb_writes));

  forward_after_stall_cover :
  cover property (@(posedge clk) disable iff (!rst_n)
      rd_advance && wb_write && forward_used && stalled_behind_wb);

  forward_in_hold_cover :
  cover property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_parity && wb_valid && !wb_parity && !pipe_adv_back && forward_used);

endmodule

bind chv_vnu chv_vnu_sva #(
    .N_MAX(N_MAX),
    .LANES(LANES)
) u_vnu_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .pipe_adv_front (pipe_adv_front),
    .pipe_adv_back  (pipe_adv_back),
    .rd_stall       (rd_stall),
    .rd_valid       (rd_valid),
    .rd_parity      (rd_parity),
    .rd_restore     (rd_restore),
    .rd_snap_post   (rd_snap_post),
    .rd_force_en    (rd_force_en),
    .force_var      (force_var),
    .force_prior    (force_prior),
    .rd_r_old       (rd_r_old),
    .rd_post_base   (rd_post_base),
    .rd_q           (rd_q),
    .sc_valid       (sc_valid),
    .wb_valid       (wb_valid),
    .wb_parity      (wb_parity),
    .wb_post_old    (wb_post_old),
    .os_valid       (os_valid),
    .init_wr_en     (init_wr_en),
    .init_wr_row    (init_wr_row),
    .copy_best_post (copy_best_post),
    .copy_best_last (copy_best_last),
    .os_offer       (os_offer),
    .rd_lane_var    (rd_lane_var_reg),
    .rd_lane_active (rd_lane_active_reg),
    .rd_lane_first  (rd_lane_first_reg),
    .wb_lane_var    (wb_lane_var_reg),
    .wb_lane_active (wb_lane_active_reg),
    .rd_forward_hit (rd_forward_hit_reg),
    .rd_forward_lane(rd_forward_lane_reg)
);

`default_nettype wire
