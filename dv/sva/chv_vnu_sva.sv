module chv_vnu_sva #(
    parameter N_MAX = 4096,
    parameter LANES = 64
) (
    input                           clk,
    input                           rst_n,
    input                           pipe_adv_front,
    input                           pipe_adv_back,
    input                           rd_stall,
    input                           rd_valid,
    input                           rd_parity,
    input                           wb_valid,
    input                           wb_parity,
    input                           os_valid,
    input                           init_wr_en,
    input [$clog2(N_MAX/LANES)-1:0] init_wr_row,
    input                           copy_best_post,
    input                           copy_best_last,
    input [              LANES-1:0] os_offer,
    input [LANES*$clog2(N_MAX)-1:0] rd_lane_var,
    input [              LANES-1:0] rd_lane_active,
    input [LANES*$clog2(N_MAX)-1:0] wb_lane_var,
    input [              LANES-1:0] wb_lane_active
);

  localparam VAR_W = $clog2(N_MAX);
  localparam BANK_W = $clog2(LANES);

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

    for (int lane = 0; lane < LANES; lane++) begin
      if (rd_lane_active[lane]) begin
        rd_hazard = rd_hazard | (shadow_pending[rd_lane_var[lane*VAR_W+:VAR_W]] &
            ~wb_writes[rd_lane_var[lane*VAR_W+:VAR_W]]);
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

  bypass_cover :
  cover property (@(posedge clk) disable iff (!rst_n) rd_advance && wb_write && (|wb_writes));

endmodule

bind chv_vnu chv_vnu_sva #(
    .N_MAX(N_MAX),
    .LANES(LANES)
) u_vnu_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .pipe_adv_front(pipe_adv_front),
    .pipe_adv_back (pipe_adv_back),
    .rd_stall      (rd_stall),
    .rd_valid      (rd_valid),
    .rd_parity     (rd_parity),
    .wb_valid      (wb_valid),
    .wb_parity     (wb_parity),
    .os_valid      (os_valid),
    .init_wr_en    (init_wr_en),
    .init_wr_row   (init_wr_row),
    .copy_best_post(copy_best_post),
    .copy_best_last(copy_best_last),
    .os_offer      (os_offer),
    .rd_lane_var   (rd_lane_var_reg),
    .rd_lane_active(rd_lane_active_reg),
    .wb_lane_var   (wb_lane_var_reg),
    .wb_lane_active(wb_lane_active_reg)
);
