module gmb_diag_group
  import gmb_pkg::*;
#(
    parameter int unsigned GROUP_LANES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic sched_group_clear_next,
    input logic [GROUP_LANES-1:0] slot_group_entry,
    input logic [GROUP_LANES-1:0] slot_group_inf,
    input logic [GROUP_LANES-1:0][STAMP_W-1:0] slot_group_stamp,
    input logic [GROUP_LANES-1:0] slot_group_next_entry,
    input logic [GROUP_LANES-1:0] slot_group_next_inf,
    input logic [GROUP_LANES-1:0][STAMP_W-1:0] slot_group_next_stamp,
    input logic [GROUP_LANES-1:0] merge_group_pop,
    input logic merge_group_popped,
    output logic group_merge_entry_q,
    output logic group_merge_inf_q,
    output logic [STAMP_W-1:0] group_merge_stamp_q,
    output logic [GROUP_LANES-1:0] group_merge_lane_q
);

  // One result is formed for the keys as they stand and one for each lane with its head
  // already popped. The pop decided in this cycle picks which result is registered, so a
  // lane that wins twice in a row is not repeated and costs no bubble.
  localparam int unsigned CHOICES = GROUP_LANES + 1;
  localparam int unsigned CHOICE_NONE = GROUP_LANES;

  // one exit, because the simulator's coverage loses the count of an arm that returns
  function automatic logic lower_wins(input logic lower_inf, input logic [STAMP_W-1:0] lower_stamp,
                                      input logic higher_inf,
                                      input logic [STAMP_W-1:0] higher_stamp);
    if (lower_inf) begin
      lower_wins = higher_inf;
    end else begin
      lower_wins = higher_inf || (lower_stamp <= higher_stamp);
    end
  endfunction

  logic [GROUP_LANES-1:0][GROUP_LANES-1:0] base_lower_wins;
  logic [GROUP_LANES-1:0][GROUP_LANES-1:0] popped_lower_wins;
  logic [GROUP_LANES-1:0][GROUP_LANES-1:0] popped_higher_wins;
  logic [CHOICES-1:0][GROUP_LANES-1:0] choice_win;
  logic [CHOICES-1:0] choice_entry;
  logic [CHOICES-1:0] choice_inf;
  logic [CHOICES-1:0][STAMP_W-1:0] choice_stamp;
  logic [CHOICES-1:0] choice_select;
  logic result_entry;
  logic result_inf;
  logic [STAMP_W-1:0] result_stamp;
  logic [GROUP_LANES-1:0] result_lane;
  logic clear_q;

  // pairwise compares, lower lane index wins ties
  always_comb begin
    base_lower_wins = '0;
    popped_lower_wins = '0;
    popped_higher_wins = '0;
    for (int lower = 0; lower < GROUP_LANES; lower++) begin
      for (int higher = lower + 1; higher < GROUP_LANES; higher++) begin
        base_lower_wins[lower][higher] = lower_wins(
          slot_group_inf[lower],
          slot_group_stamp[lower],
          slot_group_inf[higher],
          slot_group_stamp[higher]
        );
        popped_lower_wins[lower][higher] = lower_wins(
          slot_group_next_inf[lower],
          slot_group_next_stamp[lower],
          slot_group_inf[higher],
          slot_group_stamp[higher]
        );
        popped_higher_wins[lower][higher] = lower_wins(
          slot_group_inf[lower],
          slot_group_stamp[lower],
          slot_group_next_inf[higher],
          slot_group_next_stamp[higher]
        );
      end
    end
  end

  // winner of every choice
  always_comb begin
    logic pair_lower_wins;
    choice_win = '0;
    for (int choice = 0; choice < CHOICES; choice++) begin
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        choice_win[choice][lane] = 1'b1;
        for (int other = 0; other < GROUP_LANES; other++) begin
          if (other != lane) begin
            if (lane < other) begin
              if (choice == lane) begin
                pair_lower_wins = popped_lower_wins[lane][other];
              end else if (choice == other) begin
                pair_lower_wins = popped_higher_wins[lane][other];
              end else begin
                pair_lower_wins = base_lower_wins[lane][other];
              end
              choice_win[choice][lane] &= pair_lower_wins;
            end else begin
              if (choice == other) begin
                pair_lower_wins = popped_lower_wins[other][lane];
              end else if (choice == lane) begin
                pair_lower_wins = popped_higher_wins[other][lane];
              end else begin
                pair_lower_wins = base_lower_wins[other][lane];
              end
              choice_win[choice][lane] &= !pair_lower_wins;
            end
          end
        end
      end
    end
  end

  // key of every choice's winner, formed before the pop is known
  always_comb begin
    choice_entry = '0;
    choice_inf   = '0;
    choice_stamp = '0;
    for (int choice = 0; choice < CHOICES; choice++) begin
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        if (choice == lane) begin
          choice_entry[choice] |= choice_win[choice][lane] && slot_group_next_entry[lane];
          choice_inf[choice] |= choice_win[choice][lane] && slot_group_next_inf[lane];
          choice_stamp[choice] |= {STAMP_W{choice_win[choice][lane]}} & slot_group_next_stamp[lane];
        end else begin
          choice_entry[choice] |= choice_win[choice][lane] && slot_group_entry[lane];
          choice_inf[choice] |= choice_win[choice][lane] && slot_group_inf[lane];
          choice_stamp[choice] |= {STAMP_W{choice_win[choice][lane]}} & slot_group_stamp[lane];
        end
      end
    end
  end

  // Choice taken by this cycle's pop. The choice without a pop reads the group's own pop
  // from the merge, not an OR of the lane pops, because the pop is the latest input here.
  always_comb begin
    choice_select = '0;
    choice_select[CHOICE_NONE] = !merge_group_popped;
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      choice_select[lane] = merge_group_pop[lane];
    end
  end

  // one-hot result mux, the lane kept one-hot for the payload select
  always_comb begin
    result_entry = 1'b0;
    result_inf   = 1'b0;
    result_stamp = '0;
    result_lane  = '0;
    for (int choice = 0; choice < CHOICES; choice++) begin
      result_entry |= choice_select[choice] && choice_entry[choice];
      result_inf |= choice_select[choice] && choice_inf[choice];
      result_stamp |= {STAMP_W{choice_select[choice]}} & choice_stamp[choice];
      result_lane |= {GROUP_LANES{choice_select[choice]}} & choice_win[choice];
    end
  end

  // own copy of the log clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= sched_group_clear_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_merge_entry_q <= 1'b0;
      group_merge_inf_q   <= 1'b1;
      group_merge_stamp_q <= '0;
      group_merge_lane_q  <= '0;
    end else if (clear_q) begin
      group_merge_entry_q <= 1'b0;
      group_merge_inf_q   <= 1'b1;
      group_merge_stamp_q <= '0;
      group_merge_lane_q  <= '0;
    end else begin
      group_merge_entry_q <= result_entry;
      group_merge_inf_q   <= result_inf;
      group_merge_stamp_q <= result_stamp;
      group_merge_lane_q  <= result_lane;
    end
  end

endmodule
