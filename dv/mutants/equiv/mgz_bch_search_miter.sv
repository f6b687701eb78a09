module mgz_bch_search_miter
  import mgz_pkg::*;
  import mgz_bch_gf_pkg::*;
#(
    parameter int unsigned CHIEN_PAR = 90
) (
    input logic               clk,
    input logic               rst_n,
    input logic               load_s0,
    input logic               is_short_s0,
    input logic [GROUP_W-1:0] k_groups_s0,
    input gf_t  [BCH_T_MAX:0] locator_s0,
    input logic [BCH_T_W-1:0] length_s0,
    input logic               length_over_t_s0
);

  typedef struct packed {
    logic               done;
    bch_list_t          list;
    logic [BCH_T_W-1:0] found;
    logic               fail;
  } search_out_t;

  search_out_t original;
  search_out_t mutant;

  mgz_bch_search #(
      .CHIEN_PAR(CHIEN_PAR)
  ) u_original (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_s0         (load_s0),
      .is_short_s0     (is_short_s0),
      .k_groups_s0     (k_groups_s0),
      .locator_s0      (locator_s0),
      .length_s0       (length_s0),
      .length_over_t_s0(length_over_t_s0),
      .done            (original.done),
      .list            (original.list),
      .found           (original.found),
      .fail            (original.fail)
  );

  mgz_bch_search_mutant #(
      .CHIEN_PAR(CHIEN_PAR)
  ) u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_s0         (load_s0),
      .is_short_s0     (is_short_s0),
      .k_groups_s0     (k_groups_s0),
      .locator_s0      (locator_s0),
      .length_s0       (length_s0),
      .length_over_t_s0(length_over_t_s0),
      .done            (mutant.done),
      .list            (mutant.list),
      .found           (mutant.found),
      .fail            (mutant.fail)
  );

  // both copies leave the same reset, after which every input is free
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // the cut Chien blocks give both copies the same roots
  always_comb begin
    assume (u_original.u_chien_normal.roots_s1 == u_mutant.u_chien_normal.roots_s1);
    assume (u_original.u_chien_short.roots_s1 == u_mutant.u_chien_short.roots_s1);
  end

  // the fail flag counts only with the done pulse, as mgz_bch reads it
  function automatic search_out_t seen(search_out_t value);
    search_out_t result;
    result = value;
    if (!value.done) result.fail = 1'b0;
    return result;
  endfunction

  outputs_equal :
  assert property (@(posedge clk) seen(original) == seen(mutant));

  // both copies drive the cut Chien blocks alike
  logic chien_in_equal;

  assign chien_in_equal =
      (u_original.load_normal == u_mutant.load_normal) &&
      (u_original.load_short == u_mutant.load_short) &&
      (u_original.advance == u_mutant.advance) &&
      (u_original.is_short_q == u_mutant.is_short_q);

  cut_inputs_equal :
  assert property (@(posedge clk) chien_in_equal);

  // helper invariants for the induction: the copies differ only in the fail
  // flag, and only while no search runs or ends
  logic control_equal;
  logic fail_equal;

  assign control_equal = (u_original.searching_q == u_mutant.searching_q) &&
      (u_original.done_q == u_mutant.done_q) &&
      (u_original.over_t_q == u_mutant.over_t_q) &&
      (u_original.is_short_q == u_mutant.is_short_q) &&
      (u_original.length_q == u_mutant.length_q) &&
      (u_original.group_q == u_mutant.group_q) &&
      (u_original.chunk_q == u_mutant.chunk_q) &&
      (u_original.lane_base_q == u_mutant.lane_base_q) &&
      (u_original.issued_last_q == u_mutant.issued_last_q) &&
      (u_original.roots_valid_s2_q == u_mutant.roots_valid_s2_q) &&
      (u_original.roots_s2_q == u_mutant.roots_s2_q) &&
      (u_original.roots_group_s2_q == u_mutant.roots_group_s2_q) &&
      (u_original.roots_lane_base_s2_q == u_mutant.roots_lane_base_s2_q) &&
      (u_original.roots_last_s2_q == u_mutant.roots_last_s2_q) &&
      (u_original.pending_q == u_mutant.pending_q) &&
      (u_original.pending_any_q == u_mutant.pending_any_q) &&
      (u_original.pending_many_q == u_mutant.pending_many_q) &&
      (u_original.pending_last_q == u_mutant.pending_last_q) &&
      (u_original.pending_group_q == u_mutant.pending_group_q) &&
      (u_original.pending_lane_base_q == u_mutant.pending_lane_base_q) &&
      (u_original.found_q == u_mutant.found_q) &&
      (u_original.list_q == u_mutant.list_q);
  assign fail_equal = (u_original.fail_q == u_mutant.fail_q) ||
      (!u_original.searching_q && !u_original.done_q);

  helper_control :
  assert property (@(posedge clk) !started || control_equal);
  helper_fail :
  assert property (@(posedge clk) !started || fail_equal);

endmodule
