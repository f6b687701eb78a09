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
  input  logic                        bypass,
  input  logic      [DESC_ADDR_W-1:0] desc_base,
  input  logic      [  DESC_ADDR_W:0] desc_count,
  input  logic      [    LAYER_W-1:0] layers,
  input  logic                        is_short,
  output logic                        seq_regs_desc_rd_valid,
  output logic      [DESC_ADDR_W-1:0] seq_regs_desc_rd_addr,
  input  mgz_desc_t                   regs_seq_desc_rd_data,
  output logic      [            1:0] inflight,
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
  // the read data is registered before the table checks, so the descriptor
  // store's output path ends at a flop
  localparam int unsigned LAT = DESC_RD_LATENCY + 1;

  logic active_q;
  logic bypass_q;
  logic [DESC_ADDR_W-1:0] base_q;
  logic [CIRC_IDX_W-1:0] last_q;
  logic [LAYER_W-1:0] layers_q;
  logic [GROUP_W-1:0] groups_q;
  logic [CIRC_IDX_W-1:0] next_q;
  logic count_bad;
  logic start_error_q;
  logic request;

  logic [LAT-1:0] pipe_valid_q;
  logic [LAT-1:0][CIRC_IDX_W-1:0] pipe_circ_q;
  mgz_desc_t rd_data_q;

  assign count_bad = (desc_count == '0) || (desc_count > (DESC_ADDR_W + 1)'(MAX_CIRCULANTS));
  assign request   = active_q & allow & ~stop & ~start;

  // request side; the list is walked round and round until the frame stops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      bypass_q      <= 1'b0;
      start_error_q <= 1'b0;
      next_q        <= '0;
      pipe_valid_q  <= '0;
    end else begin
      start_error_q <= start & ~bypass & count_bad;
      if (start) begin
        active_q <= bypass | ~count_bad;
        bypass_q <= bypass;
        next_q   <= '0;
      end else if (stop || table_error) begin
        active_q <= 1'b0;
      end else if (request) begin
        next_q <= (next_q == last_q) ? '0 : next_q + 1'b1;
      end
      if (start || stop || table_error) begin
        pipe_valid_q <= '0;
      end else begin
        pipe_valid_q <= {pipe_valid_q[LAT-2:0], request};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      base_q   <= desc_base;
      layers_q <= layers;
      groups_q <= is_short ? GROUP_W'(SHORT_SPAN) : GROUP_W'(GROUPS);
      if (bypass) begin
        last_q <= is_short ? CIRC_IDX_W'(SHORT_SPAN - 1) : CIRC_IDX_W'(GROUPS - 1);
      end else begin
        last_q <= CIRC_IDX_W'(desc_count - 1'b1);
      end
    end
    pipe_circ_q <= {pipe_circ_q[LAT-2:0], next_q};
    if (pipe_valid_q[LAT-2]) begin
      rd_data_q <= regs_seq_desc_rd_data;
    end
  end

  assign seq_regs_desc_rd_valid = request & ~bypass_q;
  assign seq_regs_desc_rd_addr  = base_q + DESC_ADDR_W'(next_q);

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
  logic arrive;
  logic final_desc;
  logic [7:0] fault;

  assign arrive = pipe_valid_q[LAT-1];
  assign circ = pipe_circ_q[LAT-1];
  assign final_desc = (circ == last_q);

  always_comb begin
    if (bypass_q) begin
      desc = '{
          repeat_group: 1'b0,
          staircase: 1'b0,
          last_in_layer: 1'b1,
          shift: '0,
          group: GROUP_W'(circ)
      };
    end else begin
      desc = rd_data_q;
    end
  end

  always_comb begin
    fault = '0;
    if (!bypass_q) begin
      fault[0] = desc.group >= groups_q;
      fault[1] = desc.shift >= SHIFT_W'(CIRC_SIZE);
      fault[2] = desc.repeat_group && (layer_start_q || (desc.group != previous_group_q));
      fault[3] = !desc.repeat_group && seen_q[desc.group];
      fault[4] = final_desc && !desc.last_in_layer;
      fault[5] = position_q >= DEGREE_W'(MAX_LAYER_DEGREE);
      fault[6] = (layer_q >= layers_q) || (layer_q >= LAYER_W'(MAX_LAYERS));
      fault[7] = desc.repeat_group && (run_q >= RUN_W'(RUN_MAX));
    end
  end

  assign table_error = start_error_q | (arrive & (|fault) & ~start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_q          <= '0;
      lseq_q           <= '0;
      position_q       <= '0;
      previous_group_q <= '0;
      layer_start_q    <= 1'b1;
      run_q            <= '0;
      seen_q           <= '0;
    end else if (start) begin
      layer_q       <= '0;
      lseq_q        <= '0;
      position_q    <= '0;
      layer_start_q <= 1'b1;
      run_q         <= '0;
      seen_q        <= '0;
    end else if (arrive && !table_error) begin
      previous_group_q <= desc.group;
      run_q <= desc.repeat_group ? run_q + 1'b1 : RUN_W'(1);
      if (desc.last_in_layer) begin
        layer_q       <= final_desc ? '0 : layer_q + 1'b1;
        lseq_q        <= lseq_q + 1'b1;
        position_q    <= '0;
        layer_start_q <= 1'b1;
        seen_q        <= '0;
      end else begin
        position_q    <= position_q + 1'b1;
        layer_start_q <= 1'b0;
        seen_q[desc.group] <= 1'b1;
      end
    end
  end

  assign arrive_valid    = arrive & ~table_error & ~stop;
  assign arrive_desc     = desc;
  assign arrive_circ     = circ;
  assign arrive_layer    = layer_q;
  assign arrive_lseq     = lseq_q;
  assign arrive_position = IDX_W'(position_q);
  assign arrive_final    = final_desc;

endmodule
