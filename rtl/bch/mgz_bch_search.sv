module mgz_bch_search
  import mgz_pkg::*;
  import mgz_bch_gf_pkg::*;
#(
    parameter int unsigned CHIEN_PAR = 90,
    parameter int unsigned M_NORMAL = BCH_M_NORMAL,
    parameter logic [POLY_W-1:0] POLY_NORMAL = POLY_W'(BCH_POLY_NORMAL),
    parameter int unsigned M_SHORT = BCH_M_SHORT,
    parameter logic [POLY_W-1:0] POLY_SHORT = POLY_W'(BCH_POLY_SHORT)
) (
    input logic clk,
    input logic rst_n,
    input logic load_s0,
    input logic is_short_s0,
    input logic [GROUP_W-1:0] k_groups_s0,
    input gf_t [BCH_T_MAX:0] locator_s0,
    input logic [BCH_T_W-1:0] length_s0,
    input logic length_over_t_s0,
    output logic done,
    output bch_list_t list,
    output logic [BCH_T_W-1:0] found,
    output logic fail
);

  localparam int unsigned SEARCH_CHUNKS = CIRC_SIZE / CHIEN_PAR;
  localparam int unsigned SEARCH_CHUNK_W = (SEARCH_CHUNKS > 1) ? $clog2(SEARCH_CHUNKS) : 1;
  localparam int unsigned POSITION_W = $clog2(CHIEN_PAR);
  localparam int unsigned ROOT_COUNT_W = 2;

  // roots of a chunk counted up to three, summed pairwise in a balanced tree
  function automatic logic [ROOT_COUNT_W-1:0] count_roots(logic [CHIEN_PAR-1:0] roots);
    logic [ROOT_COUNT_W-1:0] counts[CHIEN_PAR];
    logic [  ROOT_COUNT_W:0] sum;
    for (int unsigned p = 0; p < CHIEN_PAR; p++) begin
      counts[p] = ROOT_COUNT_W'(roots[p]);
    end
    for (int unsigned span = 1; span < CHIEN_PAR; span = span * 2) begin
      for (int unsigned p = 0; p + span < CHIEN_PAR; p = p + 2 * span) begin
        sum = (ROOT_COUNT_W + 1)'(counts[p]) + (ROOT_COUNT_W + 1)'(counts[p+span]);
        counts[p] = sum[ROOT_COUNT_W] ? '1 : sum[ROOT_COUNT_W-1:0];
      end
    end
    return counts[0];
  endfunction

  // search control
  logic searching_q;
  logic done_q;
  logic over_t_q;
  logic is_short_q;
  logic [BCH_T_W-1:0] length_q;
  logic [BCH_T_W-1:0] found_q;
  logic fail_q;
  bch_list_t list_q;

  // chunk stepped in the Chien blocks
  logic [GROUP_W-1:0] group_q;
  logic [SEARCH_CHUNK_W-1:0] chunk_q;
  logic [LANE_W-1:0] lane_base_q;
  logic issued_last_q;

  // roots of the chunk stepped last
  logic roots_valid_s2_q;
  logic [CHIEN_PAR-1:0] roots_s2_q;
  logic [GROUP_W-1:0] roots_group_s2_q;
  logic [LANE_W-1:0] roots_lane_base_s2_q;
  logic roots_last_s2_q;

  // roots not yet listed, one listed a cycle
  logic [CHIEN_PAR-1:0] pending_q;
  logic pending_any_q;
  logic pending_many_q;
  logic pending_last_q;
  logic [GROUP_W-1:0] pending_group_q;
  logic [LANE_W-1:0] pending_lane_base_q;

  logic [CHIEN_PAR-1:0] roots_normal;
  logic [CHIEN_PAR-1:0] roots_short;
  logic [CHIEN_PAR-1:0] roots;
  logic load_normal;
  logic load_short;
  logic [ROOT_COUNT_W-1:0] roots_count_s2;
  logic [ROOT_COUNT_W-1:0] pending_count;
  logic [CHIEN_PAR-1:0] pending_below;
  logic [CHIEN_PAR-1:0] pending_rest;
  logic [CHIEN_PAR-1:0] pending_first;
  logic [POSITION_W-1:0] first_position;
  logic [BCH_T_W-1:0] found_next;
  logic finish;
  logic finish_fail;
  logic take;
  logic advance;
  logic last_chunk;

  // one search per field, only the frame's own field is loaded and stepped
  assign load_normal = load_s0 && !is_short_s0;
  assign load_short  = load_s0 && is_short_s0;

  mgz_bch_chien #(
      .M        (M_NORMAL),
      .POLY     (POLY_NORMAL),
      .CHIEN_PAR(CHIEN_PAR)
  ) u_chien_normal (
      .clk       (clk),
      .load_s0   (load_normal),
      .locator_s0(locator_s0),
      .advance_s1(advance && !is_short_q),
      .roots_s1  (roots_normal)
  );

  mgz_bch_chien #(
      .M        (M_SHORT),
      .POLY     (POLY_SHORT),
      .CHIEN_PAR(CHIEN_PAR)
  ) u_chien_short (
      .clk       (clk),
      .load_s0   (load_short),
      .locator_s0(locator_s0),
      .advance_s1(advance && is_short_q),
      .roots_s1  (roots_short)
  );

  assign roots = is_short_q ? roots_short : roots_normal;

  // lowest pending root, found by a parallel prefix of the positions below
  always_comb begin
    pending_below = pending_q << 1;
    for (int unsigned span = 1; span < CHIEN_PAR; span = span * 2) begin
      pending_below = pending_below | (pending_below << span);
    end
  end

  assign pending_rest  = pending_q & pending_below;
  assign pending_first = pending_q & ~pending_below;

  always_comb begin
    first_position = '0;
    for (int unsigned p = 0; p < CHIEN_PAR; p++) begin
      if (pending_first[p]) begin
        first_position = first_position | POSITION_W'(p);
      end
    end
  end

  // The root flags of the next cycle are registered with the roots, so that
  // the decision to step the search never waits on the 90-bit chunk.
  assign roots_count_s2 = count_roots(roots_s2_q);
  assign pending_count = count_roots(pending_q);

  assign found_next = found_q + BCH_T_W'(pending_any_q);

  // a locator of degree L has at most L roots, so the search stops at the
  // L-th, at once for L = 0
  always_comb begin
    finish = 1'b0;
    finish_fail = 1'b0;
    if (searching_q) begin
      if (over_t_q) begin
        finish = 1'b1;
        finish_fail = 1'b1;
      end else if (!pending_many_q) begin
        if (found_next == length_q) begin
          finish = 1'b1;
        end else if (pending_last_q) begin
          finish = 1'b1;
          finish_fail = 1'b1;
        end
      end
    end
  end

  // the next chunk moves in while the last root before it is listed
  assign take = searching_q && !finish && !pending_many_q && roots_valid_s2_q;
  assign advance = searching_q && !finish && !issued_last_q && (!roots_valid_s2_q || take);
  assign last_chunk = (group_q == '0) && (chunk_q == SEARCH_CHUNK_W'(SEARCH_CHUNKS - 1));

  // search control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searching_q <= 1'b0;
      done_q <= 1'b0;
      over_t_q <= 1'b0;
      is_short_q <= 1'b0;
      length_q <= '0;
      found_q <= '0;
      fail_q <= 1'b0;
    end else begin
      done_q <= finish;
      if (load_s0) begin
        searching_q <= 1'b1;
        over_t_q <= length_over_t_s0;
        is_short_q <= is_short_s0;
        length_q <= length_s0;
        found_q <= '0;
        fail_q <= 1'b0;
      end else begin
        if (finish) begin
          searching_q <= 1'b0;
          fail_q <= finish_fail;
        end
        if (searching_q) begin
          found_q <= found_next;
        end
      end
    end
  end

  // chunk stepping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
      chunk_q <= '0;
      lane_base_q <= '0;
      issued_last_q <= 1'b0;
    end else if (load_s0) begin
      group_q <= k_groups_s0 - 1'b1;
      chunk_q <= '0;
      lane_base_q <= LANE_W'(CIRC_SIZE - 1);
      issued_last_q <= 1'b0;
    end else if (advance) begin
      issued_last_q <= last_chunk;
      if (chunk_q == SEARCH_CHUNK_W'(SEARCH_CHUNKS - 1)) begin
        chunk_q <= '0;
        lane_base_q <= LANE_W'(CIRC_SIZE - 1);
        group_q <= group_q - 1'b1;
      end else begin
        chunk_q <= chunk_q + 1'b1;
        lane_base_q <= lane_base_q - LANE_W'(CHIEN_PAR);
      end
    end
  end

  // chunk roots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      roots_valid_s2_q <= 1'b0;
      roots_s2_q <= '0;
      roots_group_s2_q <= '0;
      roots_lane_base_s2_q <= '0;
      roots_last_s2_q <= 1'b0;
    end else if (load_s0) begin
      roots_valid_s2_q <= 1'b0;
    end else begin
      if (advance) begin
        roots_valid_s2_q <= 1'b1;
        roots_s2_q <= roots;
        roots_group_s2_q <= group_q;
        roots_lane_base_s2_q <= lane_base_q;
        roots_last_s2_q <= last_chunk;
      end else if (take) begin
        roots_valid_s2_q <= 1'b0;
      end
    end
  end

  // pending roots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      pending_any_q <= 1'b0;
      pending_many_q <= 1'b0;
      pending_last_q <= 1'b0;
      pending_group_q <= '0;
      pending_lane_base_q <= '0;
    end else if (load_s0) begin
      pending_q <= '0;
      pending_any_q <= 1'b0;
      pending_many_q <= 1'b0;
      pending_last_q <= 1'b0;
    end else if (take) begin
      pending_q <= roots_s2_q;
      pending_any_q <= (roots_count_s2 != '0);
      pending_many_q <= (roots_count_s2 > ROOT_COUNT_W'(1));
      pending_last_q <= roots_last_s2_q;
      pending_group_q <= roots_group_s2_q;
      pending_lane_base_q <= roots_lane_base_s2_q;
    end else if (searching_q) begin
      pending_q <= pending_rest;
      pending_any_q <= pending_many_q;
      pending_many_q <= (pending_count > ROOT_COUNT_W'(2));
    end
  end

  // error list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_q <= '0;
    end else if (load_s0) begin
      list_q <= '0;
    end else if (searching_q && pending_any_q && !over_t_q) begin
      for (int unsigned e = 0; e < BCH_T_MAX; e++) begin
        if (found_q == BCH_T_W'(e)) begin
          list_q[e].valid <= 1'b1;
          list_q[e].group <= pending_group_q;
          list_q[e].lane  <= pending_lane_base_q - LANE_W'(first_position);
        end
      end
    end
  end

  assign done  = done_q;
  assign list  = list_q;
  assign found = found_q;
  assign fail  = fail_q;

endmodule
