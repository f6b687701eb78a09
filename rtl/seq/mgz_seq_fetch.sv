module mgz_seq_fetch
  import mgz_pkg::*;
#(
    parameter  int unsigned GROUPS = GROUPS_NORMAL,
    localparam int unsigned IDX_W  = DEGREE_W - 1,
    localparam int unsigned LSEQ_W = 3
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    input  logic                        stop,
    input  logic                        allow,
    input  logic                        adopt,
    input  logic                        take,
    input  logic                        next_valid,
    input  logic                        next_bypass,
    input  logic      [DESC_ADDR_W-1:0] next_base,
    input  logic      [  DESC_ADDR_W:0] next_count,
    input  logic      [    LAYER_W-1:0] next_layers,
    input  logic                        next_short,
    input  logic      [     ITER_W-1:0] next_cap,
    output logic                        chained,
    output logic                        seq_regs_desc_rd_valid,
    output logic      [DESC_ADDR_W-1:0] seq_regs_desc_rd_addr,
    input  mgz_desc_t                   regs_seq_desc_rd_data,
    output logic      [            1:0] inflight,
    output logic                        arrive_any,
    output logic                        arrive_valid,
    output mgz_desc_t                   arrive_desc,
    output logic      [ CIRC_IDX_W-1:0] arrive_circ,
    output logic      [    LAYER_W-1:0] arrive_layer,
    output logic      [     LSEQ_W-1:0] arrive_lseq,
    output logic      [      IDX_W-1:0] arrive_position,
    output logic                        arrive_final,
    output logic                        table_error
);

  localparam int unsigned RUN_MAX = 4;
  // groups of a short frame; a harness may elaborate fewer groups than a
  // frame has
  localparam int unsigned SHORT_SPAN = (GROUPS < GROUPS_SHORT) ? GROUPS : GROUPS_SHORT;
  localparam int unsigned RUN_W = $clog2(RUN_MAX + 1);
  localparam int unsigned GROUP_SPAN = 1 << GROUP_W;
  // the arrival descriptor is registered before the table checks, so the
  // descriptor store's output path ends at a flop
  localparam int unsigned LAT = DESC_RD_LATENCY + 1;

  // request side, which walks the list pass by pass; in a frame's last
  // pass it goes on into the next frame's list instead of starting over, so
  // that the window is full when that frame starts
  logic active_q;
  logic bypass_q;
  logic [DESC_ADDR_W-1:0] base_q;
  logic [CIRC_IDX_W-1:0] last_q;
  logic [CIRC_IDX_W-1:0] next_q;
  logic [ITER_W-1:0] pass_q;
  logic [ITER_W-1:0] cap_q;
  logic ended_q;
  logic chained_q;
  logic first_q;
  logic next_bad;
  logic start_error_q;
  logic fault_pending_q;
  logic request;
  logic chain_offer;
  logic first_inflight;
  logic chain;
  logic cancel;

  // arrival side parameters, and those of the next frame until its first
  // descriptor arrives
  logic arrive_bypass_q;
  logic [CIRC_IDX_W-1:0] arrive_last_q;
  logic [LAYER_W-1:0] layers_q;
  logic [GROUP_W-1:0] groups_q;
  logic pending_bypass_q;
  logic [CIRC_IDX_W-1:0] pending_last_q;
  logic [LAYER_W-1:0] pending_layers_q;
  logic [GROUP_W-1:0] pending_groups_q;
  logic ahead_q;
  logic [DESC_ADDR_W-1:0] chain_base_q;
  logic [DESC_ADDR_W:0] chain_count_q;
  logic chain_short_q;
  logic [ITER_W-1:0] chain_cap_q;
  logic chain_match;

  logic arrive;
  logic arrive_first;
  logic [7:0] fault;
  logic ahead_now;
  logic ahead_fault;

  logic [LAT-1:0] pipe_valid_q;
  logic [LAT-1:0] pipe_first_q;
  logic [LAT-1:0][CIRC_IDX_W-1:0] pipe_circ_q;
  logic load_bypass;
  mgz_desc_t desc_q;

  function automatic logic [CIRC_IDX_W-1:0] list_last(
      input logic frame_bypass, input logic frame_short, input logic [DESC_ADDR_W:0] count);
    if (frame_bypass) begin
      list_last = frame_short ? CIRC_IDX_W'(SHORT_SPAN - 1) : CIRC_IDX_W'(GROUPS - 1);
    end else begin
      list_last = CIRC_IDX_W'(count - 1'b1);
    end
  endfunction

  assign next_bad = (next_count == '0) || (next_count > (DESC_ADDR_W + 1)'(MAX_CIRCULANTS));
  assign cancel = stop | table_error;
  assign request = active_q & ~ended_q & allow & ~cancel & ~start;
  // a frame may be taken before its first descriptor arrives, and until then
  // the pending parameters still belong to it, so the next chain waits for
  // that arrival
  assign first_inflight = first_q | (|(pipe_valid_q & pipe_first_q));
  assign chain_offer = active_q & ended_q & ~chained_q & ~first_inflight & next_valid &
      (next_bypass | ~next_bad);
  assign chain = chain_offer & ~cancel & ~start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q        <= 1'b0;
      bypass_q        <= 1'b0;
      start_error_q   <= 1'b0;
      fault_pending_q <= 1'b0;
      next_q          <= '0;
      pass_q          <= '0;
      ended_q         <= 1'b0;
      chained_q       <= 1'b0;
      first_q         <= 1'b0;
      pipe_valid_q    <= '0;
    end else begin
      start_error_q <= (start & ~next_bypass & next_bad) | (adopt & (fault_pending_q | ahead_fault));
      if (start) begin
        active_q        <= next_bypass | ~next_bad;
        bypass_q        <= next_bypass;
        next_q          <= '0;
        pass_q          <= ITER_W'(1);
        ended_q         <= 1'b0;
        chained_q       <= 1'b0;
        first_q         <= 1'b0;
        fault_pending_q <= 1'b0;
      end else if (cancel) begin
        active_q        <= 1'b0;
        ended_q         <= 1'b0;
        chained_q       <= 1'b0;
        first_q         <= 1'b0;
        fault_pending_q <= 1'b0;
      end else if (chain) begin
        bypass_q  <= next_bypass;
        next_q    <= '0;
        pass_q    <= ITER_W'(1);
        ended_q   <= 1'b0;
        chained_q <= 1'b1;
        first_q   <= 1'b1;
      end else begin
        if (adopt) begin
          chained_q       <= 1'b0;
          fault_pending_q <= 1'b0;
        end
        if (ahead_fault) begin
          active_q <= 1'b0;
          if (!adopt) begin
            fault_pending_q <= 1'b1;
          end
        end else if (request) begin
          first_q <= 1'b0;
          if (next_q != last_q) begin
            next_q <= next_q + 1'b1;
          end else if (bypass_q || (pass_q >= cap_q)) begin
            ended_q <= 1'b1;
          end else begin
            next_q <= '0;
            pass_q <= pass_q + 1'b1;
          end
        end
      end
      if (start || cancel || ahead_fault) begin
        pipe_valid_q <= '0;
      end else begin
        pipe_valid_q <= {pipe_valid_q[LAT-2:0], request};
      end
    end
  end

  // the walk's parameters load on every offer that could chain, since a
  // cancel or a start in the same cycle leaves them unread, and on every
  // take; an adopted frame matches what its chain loaded, so loading on the
  // take keeps the chain match and the table checks out of their enables
  always_ff @(posedge clk) begin
    if (take || chain_offer) begin
      base_q <= next_base;
      cap_q  <= next_cap;
      last_q <= list_last(next_bypass, next_short, next_count);
    end
    if (chain_offer) begin
      chain_base_q     <= next_base;
      chain_count_q    <= next_count;
      chain_short_q    <= next_short;
      chain_cap_q      <= next_cap;
      pending_bypass_q <= next_bypass;
      pending_last_q   <= list_last(next_bypass, next_short, next_count);
      pending_layers_q <= next_layers;
      pending_groups_q <= next_short ? GROUP_W'(SHORT_SPAN) : GROUP_W'(GROUPS);
    end
    pipe_circ_q  <= {pipe_circ_q[LAT-2:0], next_q};
    pipe_first_q <= {pipe_first_q[LAT-2:0], first_q};
    if (pipe_valid_q[LAT-2]) begin
      if (load_bypass) begin
        desc_q <= '{
            repeat_group: 1'b0,
            staircase: 1'b0,
            last_in_layer: 1'b1,
            shift: '0,
            group: GROUP_W'(pipe_circ_q[LAT-2])
        };
      end else begin
        desc_q <= regs_seq_desc_rd_data;
      end
    end
  end

  // the frame on offer must still be the one fetched ahead, or it is
  // started afresh
  assign chain_match = next_valid && (next_base == chain_base_q) &&
      (next_count == chain_count_q) && (next_bypass == pending_bypass_q) &&
      (next_short == chain_short_q) && (next_layers == pending_layers_q) &&
      (next_cap == chain_cap_q);
  assign chained = chained_q & chain_match;

  assign seq_regs_desc_rd_valid = request & ~bypass_q;
  assign seq_regs_desc_rd_addr = base_q + DESC_ADDR_W'(next_q);

  always_comb begin
    inflight = '0;
    for (int stage = 0; stage < LAT; stage++) begin
      inflight = inflight + 2'(pipe_valid_q[stage]);
    end
  end

  // arrival side: layer numbering and the table checks
  logic [CIRC_IDX_W-1:0] circ;
  mgz_desc_t desc;
  logic [LAYER_W-1:0] layer_q;
  logic [LSEQ_W-1:0] lseq_q;
  logic [DEGREE_W-1:0] position_q;
  logic [GROUP_W-1:0] previous_group_q;
  logic layer_start_q;
  logic [RUN_W-1:0] run_q;
  logic [GROUPS-1:0] seen_q;
  logic [GROUP_SPAN-1:0] seen_span;
  logic final_desc;

  logic frame_bypass;
  logic [CIRC_IDX_W-1:0] frame_last;
  logic [LAYER_W-1:0] frame_layers;
  logic [GROUP_W-1:0] frame_groups;

  assign arrive       = pipe_valid_q[LAT-1];
  assign arrive_first = pipe_first_q[LAT-1];
  assign circ         = pipe_circ_q[LAT-1];
  assign frame_bypass = arrive_bypass_q;
  assign frame_last   = arrive_last_q;
  assign frame_layers = layers_q;
  assign frame_groups = groups_q;
  assign final_desc   = (circ == frame_last);

  // the next frame's table errors wait until the frame is taken; a frame
  // taken before its first descriptor arrives is not ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= 1'b0;
    end else if (start || cancel || adopt) begin
      ahead_q <= 1'b0;
    end else if (arrive && arrive_first && chained_q) begin
      ahead_q <= 1'b1;
    end
  end

  // the next frame's arrival parameters take over one cycle before its first
  // descriptor arrives, so that the table checks read them from flops
  always_ff @(posedge clk) begin
    if (start) begin
      arrive_bypass_q <= next_bypass;
      arrive_last_q   <= list_last(next_bypass, next_short, next_count);
      layers_q        <= next_layers;
      groups_q        <= next_short ? GROUP_W'(SHORT_SPAN) : GROUP_W'(GROUPS);
    end else if (pipe_valid_q[LAT-2] && pipe_first_q[LAT-2]) begin
      arrive_bypass_q <= pending_bypass_q;
      arrive_last_q   <= pending_last_q;
      layers_q        <= pending_layers_q;
      groups_q        <= pending_groups_q;
    end
  end

  // the bypass descriptor is chosen as the read data is registered, by the
  // flag that the arrival will see (the pending one for a chained frame's
  // first descriptor), so the table checks start at flops; desc holds
  // between arrivals, and only an arrival reads it
  assign load_bypass = pipe_first_q[LAT-2] ? pending_bypass_q : arrive_bypass_q;
  assign desc = desc_q;

  // a group past the last one reads as unseen and is dropped on a write, and
  // the range check refuses its descriptor anyway
  assign seen_span = GROUP_SPAN'(seen_q);

  always_comb begin
    fault = '0;
    if (!frame_bypass) begin
      fault[0] = desc.group >= frame_groups;
      fault[1] = desc.shift >= SHIFT_W'(CIRC_SIZE);
      fault[2] = desc.repeat_group && (layer_start_q || (desc.group != previous_group_q));
      fault[3] = !desc.repeat_group && seen_span[desc.group];
      fault[4] = final_desc && !desc.last_in_layer;
      fault[5] = position_q >= DEGREE_W'(MAX_LAYER_DEGREE);
      fault[6] = (layer_q >= frame_layers) || (layer_q >= LAYER_W'(MAX_LAYERS));
      fault[7] = desc.repeat_group && (run_q >= RUN_W'(RUN_MAX));
    end
  end

  assign ahead_now   = chained_q & (ahead_q | arrive_first);
  assign ahead_fault = arrive & ahead_now & (|fault);
  assign table_error = start_error_q | (arrive & (|fault) & ~ahead_now & ~start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_q          <= '0;
      lseq_q           <= '0;
      position_q       <= '0;
      previous_group_q <= '0;
      layer_start_q    <= 1'b1;
      run_q            <= '0;
    end else if (start) begin
      layer_q       <= '0;
      position_q    <= '0;
      layer_start_q <= 1'b1;
      run_q         <= '0;
    end else if (arrive && !(|fault)) begin
      previous_group_q <= desc.group;
      run_q <= desc.repeat_group ? run_q + 1'b1 : RUN_W'(1);
      if (desc.last_in_layer) begin
        layer_q       <= final_desc ? '0 : layer_q + 1'b1;
        lseq_q        <= lseq_q + 1'b1;
        position_q    <= '0;
        layer_start_q <= 1'b1;
      end else begin
        position_q    <= position_q + 1'b1;
        layer_start_q <= 1'b0;
      end
    end
  end

  // The seen flags also take a descriptor that fails the checks, which keeps
  // the fault tree off their enables. Such a fault cancels the walk or stops
  // it ahead, and no descriptor arrives before the next start clears them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (start) begin
      seen_q <= '0;
    end else if (arrive) begin
      if (desc.last_in_layer) begin
        seen_q <= '0;
      end else begin
        seen_q <= GROUPS'(seen_span | (GROUP_SPAN'(1) << desc.group));
      end
    end
  end

  // an arrival in a cycle that cancels or starts the walk is dropped by the
  // window's own flush, which keeps the decode queue's valid off this path
  assign arrive_any      = arrive;
  assign arrive_valid    = arrive & ~(|fault);
  assign arrive_desc     = desc;
  assign arrive_circ     = circ;
  assign arrive_layer    = layer_q;
  assign arrive_lseq     = lseq_q;
  assign arrive_position = IDX_W'(position_q);
  assign arrive_final    = final_desc;

endmodule
