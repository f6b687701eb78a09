module mgz_bitdi_strided
  import mgz_pkg::*;
#(
    parameter int unsigned GROUPS = 72,
    parameter int unsigned TILE0_GROUPS = 135,
    localparam int unsigned TILE0_INDEX_W = $clog2(TILE0_GROUPS),
    localparam int unsigned GROUP_INDEX_W = $clog2(GROUPS),
    localparam int unsigned LANE_INDEX_W = $clog2(CHUNK_LANES),
    localparam int unsigned POS_W = 17
) (
    input logic clk,
    input logic rst_n,
    input logic frame_start,
    input logic frame_abort,
    input logic frame_closed,
    input logic [SUBSLOT_W-1:0] frame_subslot,
    input logic [GROUP_W-1:0] k_groups,
    input logic [GROUP_W-1:0] parity_groups,
    input logic second_stream,
    input logic [CHUNK_W-1:0] second_band,
    input logic [LANE_INDEX_W-1:0] second_lane,
    input logic [GROUP_INDEX_W-1:0] second_group,
    input logic [POS_W-1:0] second_start,
    input logic [1:0] stream_want,
    input logic [1:0] stream_fire,
    input logic [2*LLR_W-1:0] stream_llr,
    output logic tile0_write,
    output logic [TILE0_INDEX_W-1:0] tile0_group,
    output logic [LANE_INDEX_W-1:0] tile0_lane,
    output logic tile0_buffer,
    output logic [LLR_W-1:0] tile0_llr,
    output logic tile0_read_active,
    output logic tile0_read_buffer,
    output logic [TILE0_INDEX_W-1:0] tile0_read_group,
    input logic [CHUNK_LANES*LLR_W-1:0] tile0_read_data,
    input logic tile0_busy,
    output logic stall,
    output logic busy,
    output logic chunk_valid,
    output mgz_chunk_t chunk,
    input logic chunk_grant
);

  localparam int unsigned STREAMS = 2;
  localparam int unsigned BANDS = CIRC_SIZE / CHUNK_LANES;

  // write position of each stream
  typedef struct packed {
    logic started;
    logic [GROUP_INDEX_W-1:0] group;
    logic [LANE_INDEX_W-1:0] lane;
    logic [CHUNK_W-1:0] band;
    logic [POS_W-1:0] written;
  } writer_t;

  // one reader per stream tile, with its own copy of the frame it reads
  typedef struct packed {
    logic active;
    logic all_written;
    logic [SUBSLOT_W-1:0] subslot;
    logic [GROUP_W-1:0] k_groups;
    logic [GROUP_INDEX_W-1:0] last_group;
    logic [POS_W-1:0] band_step;
    logic [GROUP_INDEX_W-1:0] group;
    logic [CHUNK_W-1:0] band;
    logic [CHUNK_W-1:0] last_band;
    logic [POS_W-1:0] threshold;
  } reader_t;

  writer_t writer_q[STREAMS];
  reader_t reader_q[STREAMS];
  logic shared;
  logic shared_used_q;
  logic held_active_q;
  logic [SUBSLOT_W-1:0] held_subslot_q;
  logic [GROUP_W-1:0] held_k_groups_q;
  logic [GROUP_INDEX_W-1:0] held_last_group_q;
  logic [CHUNK_W-1:0] held_band_q;
  logic [GROUP_INDEX_W-1:0] held_group_q;
  logic [SUBSLOT_W-1:0] subslot_q;

  // the band where the second stream starts holds the tail of the first
  // stream too, unless the second stream starts on a band boundary
  assign shared = second_stream && (second_lane != '0 || second_group != '0);

  writer_t start_writer[STREAMS];
  logic [STREAMS-1:0] to_held;
  logic [CHUNK_W-1:0] first_band[STREAMS];
  logic [CHUNK_W-1:0] last_band[STREAMS];
  logic [STREAMS-1:0] has_bands;

  always_comb begin
    start_writer[0] = '0;
    start_writer[1] = '0;
    start_writer[1].group = second_group;
    start_writer[1].lane = second_lane;
    start_writer[1].band = second_band;
    start_writer[1].written = second_start;
    first_band[0] = '0;
    last_band[0] = second_stream ? second_band - 1'b1 : CHUNK_W'(BANDS - 1);
    has_bands[0] = !second_stream || second_band != '0;
    first_band[1] = shared ? second_band + 1'b1 : second_band;
    last_band[1] = CHUNK_W'(BANDS - 1);
    has_bands[1] = first_band[1] < CHUNK_W'(BANDS);
  end

  // write targets and hazards
  writer_t current[STREAMS];
  logic [STREAMS-1:0] write_tile;

  always_comb begin
    stall = 1'b0;
    for (int s = 0; s < STREAMS; s++) begin
      current[s] = writer_q[s].started ? writer_q[s] : start_writer[s];
      to_held[s] = shared && current[s].band == second_band;
      if (stream_want[s] && !to_held[s] && reader_q[s].active
          && (reader_q[s].all_written
          || (CHUNK_W + 1)'(current[s].band) >= (CHUNK_W + 1)'(reader_q[s].band) + (CHUNK_W + 1)'(2))) begin
        stall = 1'b1;
      end
      if (stream_want[s] && to_held[s] && held_active_q) begin
        stall = 1'b1;
      end
      if (stream_want[s] && !writer_q[s].started && reader_q[s].active) begin
        stall = 1'b1;
      end
    end
    if (stream_want[0] && tile0_busy) begin
      stall = 1'b1;
    end
  end

  assign write_tile = stream_fire & ~to_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        writer_q[s] <= '0;
      end
      subslot_q <= '0;
    end else if (frame_start || frame_abort) begin
      for (int s = 0; s < STREAMS; s++) begin
        writer_q[s] <= '0;
      end
      subslot_q <= frame_subslot;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (stream_fire[s]) begin
          writer_q[s].started <= 1'b1;
          writer_q[s].written <= current[s].written + 1'b1;
          if (current[s].group == GROUP_INDEX_W'(parity_groups - 1'b1)) begin
            writer_q[s].group <= '0;
            if (current[s].lane == LANE_INDEX_W'(CHUNK_LANES - 1)) begin
              writer_q[s].lane <= '0;
              writer_q[s].band <= current[s].band + 1'b1;
            end else begin
              writer_q[s].lane <= current[s].lane + 1'b1;
              writer_q[s].band <= current[s].band;
            end
          end else begin
            writer_q[s].group <= current[s].group + 1'b1;
            writer_q[s].lane  <= current[s].lane;
            writer_q[s].band  <= current[s].band;
          end
        end
      end
    end
  end

  // tiles: the first stream borrows the lane's sequential-mode tile, which is
  // idle in column-row frames, the second has a ping-pong pair of its own,
  // and the held band has one buffer
  logic [CHUNK_LANES*LLR_W-1:0] tile_data[STREAMS];
  logic [CHUNK_LANES*LLR_W-1:0] held_data;
  logic [GROUPS-1:0] held_mask_a;
  logic [GROUPS-1:0] held_mask_b;
  logic [GROUPS-1:0] second_mask;

  assign tile0_write = write_tile[0];
  assign tile0_group = TILE0_INDEX_W'(current[0].group);
  assign tile0_lane = current[0].lane;
  assign tile0_buffer = current[0].band[0];
  assign tile0_llr = stream_llr[0+:LLR_W];
  assign tile0_read_active = reader_q[0].active;
  assign tile0_read_buffer = reader_q[0].band[0];
  assign tile0_read_group = TILE0_INDEX_W'(reader_q[0].group);
  assign tile_data[0] = tile0_read_data;

  always_comb begin
    second_mask = '0;
    second_mask[current[1].group] = 1'b1;
  end

  mgz_bitdi_tile #(
      .GROUPS (GROUPS),
      .WAYS   (1),
      .BUFFERS(2)
  ) u_second (
      .clk           (clk),
      .write_valid   (write_tile[1]),
      .write_mask_a  (second_mask),
      .write_lane_a  (current[1].lane),
      .write_buffer_a(current[1].band[0]),
      .write_data_a  (stream_llr[LLR_W+:LLR_W]),
      .write_mask_b  ('0),
      .write_lane_b  ('0),
      .write_buffer_b(1'b0),
      .write_data_b  ('0),
      .read_buffer   (reader_q[1].band[0]),
      .read_group    (reader_q[1].group),
      .read_data     (tile_data[1])
  );

  // both streams may write the held band in one cycle, always in different lanes
  always_comb begin
    held_mask_a = '0;
    held_mask_b = '0;
    if (stream_fire[0] && to_held[0]) begin
      held_mask_a[current[0].group] = 1'b1;
    end
    if (stream_fire[1] && to_held[1]) begin
      held_mask_b[current[1].group] = 1'b1;
    end
  end

  mgz_bitdi_tile #(
      .GROUPS (GROUPS),
      .WAYS   (1),
      .BUFFERS(1)
  ) u_held (
      .clk           (clk),
      .write_valid   (held_mask_a != '0 || held_mask_b != '0),
      .write_mask_a  (held_mask_a),
      .write_lane_a  (current[0].lane),
      .write_buffer_a(1'b0),
      .write_data_a  (stream_llr[0+:LLR_W]),
      .write_mask_b  (held_mask_b),
      .write_lane_b  (current[1].lane),
      .write_buffer_b(1'b0),
      .write_data_b  (stream_llr[LLR_W+:LLR_W]),
      .read_buffer   (1'b0),
      .read_group    (held_group_q),
      .read_data     (held_data)
  );

  // readers: chunk (band, g) of a stream is complete once parity index
  // (24 * band + 23) * Q + g has been written
  logic [STREAMS-1:0] ready;
  logic [STREAMS-1:0] grant;
  logic held_grant;
  logic [POS_W-1:0] band_step_q;
  logic [POS_W-1:0] start_threshold_q[STREAMS];
  logic [GROUP_W-1:0] parity_groups_q;
  logic [CHUNK_W-1:0] first_band_q[STREAMS];

  // reader constants of the frame, registered in two steps well ahead of the
  // first parity llr
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_groups_q <= '0;
      band_step_q <= '0;
      for (int s = 0; s < STREAMS; s++) begin
        first_band_q[s] <= '0;
        start_threshold_q[s] <= '0;
      end
    end else begin
      parity_groups_q <= parity_groups;
      band_step_q <= POS_W'(parity_groups_q) * POS_W'(CHUNK_LANES - 1) + 1'b1;
      for (int s = 0; s < STREAMS; s++) begin
        first_band_q[s] <= first_band[s];
        start_threshold_q[s] <= band_threshold(first_band_q[s], parity_groups_q);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      ready[s] = reader_q[s].active
          && (reader_q[s].all_written || reader_q[s].threshold <= writer_q[s].written);
    end
    grant = '0;
    held_grant = 1'b0;
    if (chunk_grant) begin
      if (ready[0]) begin
        grant[0] = 1'b1;
      end else if (ready[1]) begin
        grant[1] = 1'b1;
      end else if (held_active_q) begin
        held_grant = 1'b1;
      end
    end
    chunk_valid = ready != '0 || held_active_q;
    chunk = '0;
    chunk.kind = CHUNK_DATA;
    if (ready[0] || ready[1]) begin
      for (int s = STREAMS - 1; s >= 0; s--) begin
        if (ready[s]) begin
          chunk.subslot = reader_q[s].subslot;
          chunk.group = reader_q[s].k_groups + GROUP_W'(reader_q[s].group);
          chunk.chunk = reader_q[s].band;
          chunk.data = tile_data[s];
        end
      end
    end else begin
      chunk.subslot = held_subslot_q;
      chunk.group = held_k_groups_q + GROUP_W'(held_group_q);
      chunk.chunk = held_band_q;
      chunk.data = held_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        reader_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (grant[s]) begin
          if (reader_q[s].group == reader_q[s].last_group) begin
            reader_q[s].group <= '0;
            reader_q[s].band <= reader_q[s].band + 1'b1;
            reader_q[s].threshold <= reader_q[s].threshold + reader_q[s].band_step;
            if (reader_q[s].band == reader_q[s].last_band) begin
              reader_q[s].active <= 1'b0;
            end
          end else begin
            reader_q[s].group <= reader_q[s].group + 1'b1;
            reader_q[s].threshold <= reader_q[s].threshold + 1'b1;
          end
        end
        if (frame_abort && !reader_q[s].all_written) begin
          reader_q[s].active <= 1'b0;
        end else if (stream_fire[s] && !writer_q[s].started && has_bands[s]) begin
          reader_q[s].active <= 1'b1;
          reader_q[s].all_written <= 1'b0;
          reader_q[s].subslot <= subslot_q;
          reader_q[s].k_groups <= k_groups;
          reader_q[s].last_group <= GROUP_INDEX_W'(parity_groups - 1'b1);
          reader_q[s].band_step <= band_step_q;
          reader_q[s].group <= '0;
          reader_q[s].band <= first_band[s];
          reader_q[s].last_band <= last_band[s];
          reader_q[s].threshold <= start_threshold_q[s];
        end else if (frame_closed && reader_q[s].active) begin
          reader_q[s].all_written <= 1'b1;
        end
      end
    end
  end

  // the held band is read once the frame is closed and every write has landed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_used_q <= 1'b0;
      held_active_q <= 1'b0;
      held_group_q <= '0;
      held_band_q <= '0;
      held_subslot_q <= '0;
      held_k_groups_q <= '0;
      held_last_group_q <= '0;
    end else begin
      if (frame_abort) begin
        shared_used_q <= 1'b0;
      end else if (held_mask_a != '0 || held_mask_b != '0) begin
        shared_used_q <= 1'b1;
      end
      if (held_grant) begin
        if (held_group_q == held_last_group_q) begin
          held_active_q <= 1'b0;
          held_group_q  <= '0;
        end else begin
          held_group_q <= held_group_q + 1'b1;
        end
      end
      if (frame_closed && shared_used_q && !held_active_q && !frame_abort) begin
        shared_used_q <= 1'b0;
        held_active_q <= 1'b1;
        held_group_q <= '0;
        held_band_q <= second_band;
        held_subslot_q <= subslot_q;
        held_k_groups_q <= k_groups;
        held_last_group_q <= GROUP_INDEX_W'(parity_groups - 1'b1);
      end
    end
  end

  assign busy = reader_q[0].active || reader_q[1].active || held_active_q || shared_used_q;

  function automatic logic [POS_W-1:0] band_threshold(logic [CHUNK_W-1:0] band,
                                                      logic [GROUP_W-1:0] groups);
    logic [POS_W-1:0] last_lane;
    last_lane = POS_W'(band) * POS_W'(CHUNK_LANES) + POS_W'(CHUNK_LANES - 1);
    return last_lane * POS_W'(groups) + 1'b1;
  endfunction

endmodule
