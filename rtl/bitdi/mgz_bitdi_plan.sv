module mgz_bitdi_plan
  import mgz_pkg::*;
#(
    parameter int unsigned TILE_GROUPS = 135,
    parameter int unsigned WAYS = 12,
    localparam int unsigned TILE_INDEX_W = $clog2(TILE_GROUPS),
    localparam int unsigned WAY_W = $clog2(WAYS),
    localparam int unsigned LANE_INDEX_W = $clog2(CHUNK_LANES),
    localparam int unsigned SLOT_W = $clog2(2 * CHUNK_LANES),
    localparam int unsigned BAND_W = CHUNK_W
) (
    input logic [LBEAT_PAYLOAD_W-1:0] payload,
    input logic [BPC_W-1:0] bits,
    input logic [GROUP_W-1:0] parity_groups,
    input logic [LANE_INDEX_W-1:0] nat_offset,
    input logic [TILE_INDEX_W-1:0] par_group,
    input logic [LANE_INDEX_W-1:0] par_lane,
    input logic [BAND_W-1:0] par_band,
    output logic [CHUNK_LANES*LLR_W-1:0] nat_rotated,
    output logic [CHUNK_LANES-1:0] nat_mask_current,
    output logic [CHUNK_LANES-1:0] nat_mask_next,
    output logic nat_complete,
    output logic [SLOT_W-1:0] nat_end,
    output logic [TILE_INDEX_W:0] par_end,
    output logic par_wrap,
    output logic [LANE_INDEX_W-1:0] par_lane_b,
    output logic [BAND_W-1:0] par_band_b,
    output logic [BAND_W-1:0] par_band_last
);

  // natural order: b llrs at offset p of the current chunk, spilling into the next

  assign nat_end = SLOT_W'(nat_offset) + SLOT_W'(bits);
  assign nat_complete = nat_end >= SLOT_W'(CHUNK_LANES);

  always_comb begin
    for (int e = 0; e < CHUNK_LANES; e++) begin
      logic [SLOT_W-1:0] distance;
      distance = (LANE_INDEX_W'(e) >= nat_offset)
          ? SLOT_W'(e) - SLOT_W'(nat_offset)
          : SLOT_W'(e) + SLOT_W'(CHUNK_LANES) - SLOT_W'(nat_offset);
      if (distance >= SLOT_W'(WAYS)) begin
        distance = '0;
      end
      nat_rotated[LLR_W*e+:LLR_W] = llr_at(payload, WAY_W'(distance));
      nat_mask_current[e] = LANE_INDEX_W'(e) >= nat_offset && SLOT_W'(e) < nat_end;
      nat_mask_next[e] = SLOT_W'(e) + SLOT_W'(CHUNK_LANES) < nat_end;
    end
  end

  // strided parity: llr k of the cell goes to group (g + k) mod Q, lane n or n + 1
  assign par_end = (TILE_INDEX_W + 1)'(par_group) + (TILE_INDEX_W + 1)'(bits);
  assign par_wrap = par_end >= (TILE_INDEX_W + 1)'(parity_groups);
  assign par_lane_b = (par_lane == LANE_INDEX_W'(CHUNK_LANES - 1)) ? '0 : par_lane + 1'b1;
  assign par_band_b = (par_lane == LANE_INDEX_W'(CHUNK_LANES - 1)) ? par_band + 1'b1 : par_band;
  assign par_band_last = par_wrap ? par_band_b : par_band;

  function automatic logic [LLR_W-1:0] llr_at(logic [LBEAT_PAYLOAD_W-1:0] llrs,
                                              logic [WAY_W-1:0] index);
    logic [LLR_W-1:0] result;
    result = '0;
    for (int k = 0; k < WAYS; k++) begin
      if (index == WAY_W'(k)) begin
        result = llrs[LLR_W*k+:LLR_W];
      end
    end
    return result;
  endfunction

endmodule
