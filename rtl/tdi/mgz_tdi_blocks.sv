module mgz_tdi_blocks
  import mgz_pkg::*;
  import mgz_tdi_pkg::*;
#(
    parameter int unsigned STREAMS = 8
) (
    input logic clk,
    input logic rst_n,

    // takes
    input  logic                         take_blocks_valid,
    input  mgz_tdi_block_t               take_blocks_block,
    output logic           [STREAMS-1:0] blocks_take_entry,
    output logic           [STREAMS-1:0] tdi_cellin_ti_free,

    // writes
    input logic                          write_blocks_done_valid,
    input logic           [STREAM_W-1:0] write_blocks_done_stream,
    input logic                          write_blocks_done_entry,
    input mgz_frame_err_e                write_blocks_done_err,

    input logic [STREAMS-1:0] pool_tdi_stream_room,

    // fills
    output logic              blocks_fill_valid,
    output mgz_tdi_fill_job_t blocks_fill_job,
    input  logic              fill_blocks_ready,
    output logic              blocks_fill_drop,
    output logic              blocks_fill_drop_buffer,
    input  logic              fill_blocks_done_valid,
    input  logic              fill_blocks_done_buffer,
    input  mgz_frame_err_e    fill_blocks_done_err,

    // offer
    output logic             tdi_cellin_offer_valid,
    output mgz_tdi_offer_t   tdi_cellin_offer,
    input  logic             cellin_tdi_offer_take,
    input  logic             cellin_tdi_offer_done,
    input  mgz_tdi_outcome_e cellin_tdi_offer_outcome,

    // read-out
    output logic              blocks_readout_start,
    output logic              blocks_readout_buffer,
    output mgz_tdi_addr_job_t blocks_readout_job,
    input  logic              readout_blocks_done_valid,
    input  logic              readout_blocks_done_buffer,

    // registers
    output mgz_bank_use_t tdi_regs_bank_take,
    output mgz_bank_use_t tdi_regs_bank_release,
    output mgz_tdi_evt_t  tdi_regs_evt
);

  // stream numbers wrap in SELECT_W bits, so STREAMS must be a power of two
  localparam int unsigned SELECT_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;
  localparam int unsigned P_COUNTER_W = TDI_NFEC_W + 1;
  localparam int unsigned ERR_QUEUE_DEPTH = 4;
  localparam int unsigned ERR_QUEUE_W = $clog2(ERR_QUEUE_DEPTH);

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_PENDING,
    ENTRY_READABLE,
    ENTRY_FAILED
  } entry_state_e;

  typedef enum logic [1:0] {
    BUFFER_EMPTY,
    BUFFER_FILLING,
    BUFFER_FULL,
    BUFFER_READING
  } buffer_state_e;

  typedef enum logic [2:0] {
    OFFER_NONE,
    OFFER_PREPARE,
    OFFER_SHIFT,
    OFFER_OPEN,
    OFFER_LOCKED
  } offer_state_e;

  // a TI buffer entry's record; stream and entry are its place
  typedef struct packed {
    mgz_frame_err_e err;
    mgz_tdi_shape_t shape;
    mgz_tdi_gen_t   generator;
    mgz_tdi_frame_t frame;
  } entry_record_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    mgz_frame_err_e err;
  } err_event_t;

  // P candidate: the counter bit-reversed over N_d bits
  function automatic logic [TDI_CELLS_W-1:0] p_candidate(logic [P_COUNTER_W-1:0] counter,
                                                         logic [TDI_ND_W-1:0] n_d);
    logic [ TDI_ND_MAX-1:0] wide;
    logic [ TDI_ND_MAX-1:0] reversed;
    logic [TDI_CELLS_W-1:0] result;
    wide = TDI_ND_MAX'(counter);
    for (int unsigned b = 0; b < TDI_ND_MAX; b++) begin
      reversed[b] = wide[TDI_ND_MAX-1-b];
    end
    result = '0;
    for (int unsigned n = TDI_ND_MIN; n <= TDI_ND_MAX; n++) begin
      if (n_d == TDI_ND_W'(n)) begin
        result = TDI_CELLS_W'(reversed >> (TDI_ND_MAX - n));
      end
    end
    return result;
  endfunction

  // per stream and entry
  entry_state_e [STREAMS-1:0][TDI_ENTRIES-1:0] entry_state_q;
  entry_record_t [STREAMS-1:0][TDI_ENTRIES-1:0] entry_record_q;
  logic [STREAMS-1:0][TDI_ENTRIES-1:0] entry_filled_q;

  // per stream
  logic [STREAMS-1:0] take_entry_q;
  logic [STREAMS-1:0] fill_entry_q;
  logic [STREAMS-1:0][TDI_NFEC_W-1:0] fill_r_q;
  logic [STREAMS-1:0] leave_entry_q;
  logic [STREAMS-1:0][TDI_NFEC_W-1:0] leave_r_q;
  logic [STREAMS-1:0][P_COUNTER_W-1:0] p_counter_q;

  // FEC buffers
  buffer_state_e [TDI_FEC_BUFFERS-1:0] buffer_state_q;
  logic [TDI_FEC_BUFFERS-1:0][STREAM_W-1:0] buffer_stream_q;
  logic [TDI_FEC_BUFFERS-1:0] buffer_entry_q;
  logic [TDI_FEC_BUFFERS-1:0][TDI_NFEC_W-1:0] buffer_r_q;
  logic [TDI_FEC_BUFFERS-1:0] buffer_last_q;
  mgz_frame_err_e [TDI_FEC_BUFFERS-1:0] buffer_err_q;
  logic buffer_first_q;

  // fill choice
  logic pick_valid_q;
  logic [SELECT_W-1:0] pick_stream_q;
  logic [SELECT_W-1:0] pick_last_q;
  logic fill_valid_q;
  mgz_tdi_fill_job_t fill_job_q;
  logic drop_q;
  logic drop_buffer_q;

  // offer
  offer_state_e offer_state_q;
  logic offer_buffer_q;
  logic offer_entry_q;
  mgz_tdi_offer_t offer_q;
  mgz_tdi_addr_job_t offer_job_q;
  logic [P_COUNTER_W-1:0] offer_counter_q;
  logic [1:0][TDI_CELLS_W-1:0] offer_candidate_q;
  logic [P_COUNTER_W-1:0] offer_counter_next_q;

  // outputs
  logic readout_start_q;
  logic readout_buffer_q;
  mgz_tdi_addr_job_t readout_job_q;
  mgz_bank_use_t bank_take_q;
  mgz_bank_use_t bank_release_q;
  logic block_event_q;
  logic [STREAM_W-1:0] block_event_stream_q;
  err_event_t [ERR_QUEUE_DEPTH-1:0] err_queue_q;
  logic [ERR_QUEUE_W-1:0] err_queue_head_q;
  logic [ERR_QUEUE_W:0] err_queue_count_q;
  logic err_event_q;
  err_event_t err_event_data_q;

  // fill candidates
  logic [STREAMS-1:0] fill_open;
  logic [STREAMS-1:0] fill_request;
  logic [SELECT_W-1:0] pick_next;
  logic buffer_empty_any;

  // commit of the picked stream
  logic [SELECT_W-1:0] commit_select;
  logic commit_entry;
  entry_state_e commit_entry_state;
  mgz_tdi_shape_t commit_shape;
  mgz_frame_err_e commit_err;
  logic commit_failed;
  logic commit_target;
  logic [TDI_NFEC_W-1:0] commit_r_next;
  logic commit_last;
  logic commit;

  // fill done
  logic fill_done_dropped;
  logic fill_done_accept;

  // offer choice and outcome
  logic [TDI_FEC_BUFFERS-1:0] buffer_offerable;
  logic offer_choice;
  logic [SELECT_W-1:0] choice_select;
  logic [SELECT_W-1:0] offer_select;
  entry_record_t offer_record;
  mgz_frame_err_e offer_err;
  logic candidate_kept_first;
  logic outcome_now;
  logic leave_now;
  logic admit_now;
  logic return_now;

  // withdrawal
  logic other_buffer;
  logic [SELECT_W-1:0] other_select;
  logic other_full_ready;
  logic [STREAMS-1:0] offer_stream_onehot;
  logic fill_elsewhere;
  logic withdraw;
  logic withdraw_drop_other;

  // error events
  logic take_err;
  logic write_err;
  logic fill_err;
  err_event_t [2:0] err_push;
  logic [2:0] err_push_valid;
  logic err_pop;

  logic [SELECT_W-1:0] take_select;
  logic [SELECT_W-1:0] write_select;

  assign take_select  = take_blocks_block.stream[SELECT_W-1:0];
  assign write_select = write_blocks_done_stream[SELECT_W-1:0];

  // a stream can fill when its next FEC block's TI block is readable or failed
  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      fill_open[s] = ((entry_state_q[s][fill_entry_q[s]] == ENTRY_READABLE)
          || (entry_state_q[s][fill_entry_q[s]] == ENTRY_FAILED))
          && !entry_filled_q[s][fill_entry_q[s]];
    end
  end

  assign fill_request = fill_open & pool_tdi_stream_room;
  assign buffer_empty_any = (buffer_state_q[0] == BUFFER_EMPTY)
      || (buffer_state_q[1] == BUFFER_EMPTY);

  // round robin from the stream after the last one filled
  always_comb begin
    pick_next = pick_last_q;
    for (int unsigned i = STREAMS; i >= 1; i--) begin
      if (fill_request[SELECT_W'(pick_last_q+SELECT_W'(i))]) begin
        pick_next = SELECT_W'(pick_last_q + SELECT_W'(i));
      end
    end
  end

  // commit, checked again against the state of this cycle
  assign commit_select = pick_stream_q;
  assign commit_entry = fill_entry_q[commit_select];
  assign commit_entry_state = entry_state_q[commit_select][commit_entry];
  assign commit_shape = entry_record_q[commit_select][commit_entry].shape;
  assign commit_err = entry_record_q[commit_select][commit_entry].err;
  assign commit_failed = (commit_entry_state == ENTRY_FAILED);
  assign commit_target = (buffer_state_q[0] != BUFFER_EMPTY);
  assign commit_r_next = fill_r_q[commit_select] + TDI_NFEC_W'(1);
  assign commit_last = (commit_r_next == commit_shape.n_fec);
  assign commit = pick_valid_q && fill_open[commit_select] && pool_tdi_stream_room[commit_select]
      && buffer_empty_any && !withdraw && (commit_failed || !fill_valid_q);

  // fill done; a drop in the same cycle wins
  assign fill_done_dropped = withdraw_drop_other && (fill_blocks_done_buffer == other_buffer);
  assign fill_done_accept = fill_blocks_done_valid
      && (buffer_state_q[fill_blocks_done_buffer] == BUFFER_FILLING) && !fill_done_dropped;

  // offer the full buffer that holds its stream's next FEC block to leave
  always_comb begin
    for (int unsigned b = 0; b < TDI_FEC_BUFFERS; b++) begin
      logic [SELECT_W-1:0] select;
      select = buffer_stream_q[b][SELECT_W-1:0];
      buffer_offerable[b] = (buffer_state_q[b] == BUFFER_FULL)
          && (buffer_entry_q[b] == leave_entry_q[select]) && (buffer_r_q[b] == leave_r_q[select]);
    end
  end

  assign offer_choice = (buffer_offerable[0] && buffer_offerable[1]) ? buffer_first_q
      : buffer_offerable[1];
  assign choice_select = buffer_stream_q[offer_choice][SELECT_W-1:0];
  assign offer_select = offer_q.stream[SELECT_W-1:0];
  assign offer_record = entry_record_q[choice_select][buffer_entry_q[offer_choice]];
  // the TI block's error, else the fill's
  assign offer_err = (offer_record.err != ERR_NONE) ? offer_record.err : buffer_err_q[offer_choice];
  assign candidate_kept_first = (offer_candidate_q[0] < offer_q.n_cells);

  // outcome, possibly in the cycle of the take
  assign outcome_now = cellin_tdi_offer_done && ((offer_state_q == OFFER_LOCKED)
      || ((offer_state_q == OFFER_OPEN) && cellin_tdi_offer_take));
  assign admit_now = outcome_now && (cellin_tdi_offer_outcome == TDI_ADMIT);
  assign leave_now = outcome_now && ((cellin_tdi_offer_outcome == TDI_ADMIT)
      || (cellin_tdi_offer_outcome == TDI_LEAVE));
  assign return_now = outcome_now && (cellin_tdi_offer_outcome == TDI_RETURN);

  // withdrawal of an unlocked offer whose stream has lost its pool room
  assign other_buffer = !offer_buffer_q;
  assign other_select = buffer_stream_q[other_buffer][SELECT_W-1:0];
  assign other_full_ready = (buffer_state_q[other_buffer] == BUFFER_FULL)
      && (buffer_stream_q[other_buffer] != offer_q.stream) && pool_tdi_stream_room[other_select];

  always_comb begin
    offer_stream_onehot = '0;
    offer_stream_onehot[offer_select] = 1'b1;
  end

  assign fill_elsewhere = |(fill_request & ~offer_stream_onehot);
  assign withdraw = (offer_state_q == OFFER_OPEN) && !cellin_tdi_offer_take
      && !pool_tdi_stream_room[offer_select] && (other_full_ready || fill_elsewhere);
  assign withdraw_drop_other = withdraw && (buffer_stream_q[other_buffer] == offer_q.stream)
      && ((buffer_state_q[other_buffer] == BUFFER_FILLING)
      || (buffer_state_q[other_buffer] == BUFFER_FULL));

  // TI buffer entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_state_q  <= '{default: '{default: ENTRY_FREE}};
      entry_filled_q <= '0;
      take_entry_q   <= '0;
    end else begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        for (int unsigned e = 0; e < TDI_ENTRIES; e++) begin
          if (take_blocks_valid && (take_select == SELECT_W'(s)) && (take_blocks_block.entry == 1'(e)))
          begin
            entry_state_q[s][e] <= (take_blocks_block.err == ERR_NONE) ? ENTRY_PENDING
                : ENTRY_FAILED;
          end
          if (write_blocks_done_valid && (write_select == SELECT_W'(s))
              && (write_blocks_done_entry == 1'(e)) && (entry_state_q[s][e] == ENTRY_PENDING)) begin
            entry_state_q[s][e] <= (write_blocks_done_err == ERR_NONE) ? ENTRY_READABLE
                : ENTRY_FAILED;
          end
          if (leave_now && offer_q.last && (offer_select == SELECT_W'(s)) && (offer_entry_q == 1'(e)))
          begin
            entry_state_q[s][e] <= ENTRY_FREE;
          end
          if (take_blocks_valid && (take_select == SELECT_W'(s)) && (take_blocks_block.entry == 1'(e)))
          begin
            entry_filled_q[s][e] <= 1'b0;
          end
          if (commit && commit_last && (commit_select == SELECT_W'(s)) && (commit_entry == 1'(e))) begin
            entry_filled_q[s][e] <= 1'b1;
          end
        end
        if (withdraw && (offer_select == SELECT_W'(s))) begin
          entry_filled_q[s] <= '0;
        end
        if (take_blocks_valid && (take_select == SELECT_W'(s))) begin
          take_entry_q[s] <= !take_blocks_block.entry;
        end
      end
    end
  end

  // records are read only while their entry is taken
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      for (int unsigned e = 0; e < TDI_ENTRIES; e++) begin
        if (take_blocks_valid && (take_select == SELECT_W'(s)) && (take_blocks_block.entry == 1'(e)))
        begin
          entry_record_q[s][e] <= '{
              err: take_blocks_block.err,
              shape: take_blocks_block.shape,
              generator: take_blocks_block.generator,
              frame: take_blocks_block.frame
          };
        end
        if (write_blocks_done_valid && (write_select == SELECT_W'(s))
            && (write_blocks_done_entry == 1'(e)) && (entry_state_q[s][e] == ENTRY_PENDING)) begin
          entry_record_q[s][e].err <= write_blocks_done_err;
        end
      end
    end
  end

  assign blocks_take_entry = take_entry_q;

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      tdi_cellin_ti_free[s] = (entry_state_q[s][take_entry_q[s]] == ENTRY_FREE);
    end
  end

  // fill and leave positions, P counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_entry_q  <= '0;
      fill_r_q      <= '0;
      leave_entry_q <= '0;
      leave_r_q     <= '0;
      p_counter_q   <= '0;
    end else begin
      if (commit) begin
        if (commit_last) begin
          fill_entry_q[commit_select] <= !commit_entry;
          fill_r_q[commit_select] <= '0;
        end else begin
          fill_r_q[commit_select] <= commit_r_next;
        end
      end

      // the withdrawn FEC block is its stream's next to leave
      if (withdraw) begin
        fill_entry_q[offer_select] <= offer_entry_q;
        fill_r_q[offer_select] <= offer_q.r;
      end

      if (leave_now) begin
        if (offer_q.last) begin
          leave_entry_q[offer_select] <= !offer_entry_q;
          leave_r_q[offer_select] <= '0;
          p_counter_q[offer_select] <= '0;
        end else begin
          leave_r_q[offer_select]   <= offer_q.r + TDI_NFEC_W'(1);
          p_counter_q[offer_select] <= offer_counter_next_q;
        end
      end
    end
  end

  // fill choice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_stream_q <= '0;
      pick_last_q   <= '0;
    end else begin
      pick_valid_q <= !pick_valid_q && (|fill_request) && buffer_empty_any;
      if (!pick_valid_q) begin
        pick_stream_q <= pick_next;
      end
      if (commit) begin
        pick_last_q <= commit_select;
      end
    end
  end

  // fill job, held until taken or dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q  <= 1'b0;
      fill_job_q    <= '0;
      drop_q        <= 1'b0;
      drop_buffer_q <= 1'b0;
    end else begin
      drop_q <= withdraw_drop_other && (buffer_state_q[other_buffer] == BUFFER_FILLING);
      if (withdraw_drop_other) begin
        drop_buffer_q <= other_buffer;
      end
      if (fill_valid_q && fill_blocks_ready) begin
        fill_valid_q <= 1'b0;
      end
      if (fill_valid_q && !fill_blocks_ready && withdraw_drop_other
          && (fill_job_q.buffer == other_buffer)) begin
        fill_valid_q <= 1'b0;
      end
      if (commit && !commit_failed) begin
        fill_valid_q <= 1'b1;
      end

      // A commit needs a free job register, so the job loads in every cycle
      // in which the register is free; this keeps the commit checks out of
      // the record multiplexer's path.
      if (!fill_valid_q) begin
        fill_job_q <= '{
            buffer: commit_target,
            stream: STREAM_W'(commit_select),
            r: fill_r_q[commit_select],
            shape: commit_shape
        };
      end
    end
  end

  assign blocks_fill_valid = fill_valid_q;
  assign blocks_fill_job = fill_job_q;
  assign blocks_fill_drop = drop_q;
  assign blocks_fill_drop_buffer = drop_buffer_q;

  // FEC buffers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_state_q  <= '{default: BUFFER_EMPTY};
      buffer_stream_q <= '0;
      buffer_entry_q  <= '0;
      buffer_r_q      <= '0;
      buffer_last_q   <= '0;
      buffer_err_q    <= '{default: ERR_NONE};
      buffer_first_q  <= 1'b0;
    end else begin
      if (fill_done_accept) begin
        buffer_state_q[fill_blocks_done_buffer] <= BUFFER_FULL;
        buffer_err_q[fill_blocks_done_buffer]   <= fill_blocks_done_err;
      end
      if (readout_blocks_done_valid
          && (buffer_state_q[readout_blocks_done_buffer] == BUFFER_READING)) begin
        buffer_state_q[readout_blocks_done_buffer] <= BUFFER_EMPTY;
      end
      if (outcome_now && !return_now) begin
        buffer_state_q[offer_buffer_q] <= admit_now ? BUFFER_READING : BUFFER_EMPTY;
      end
      if (withdraw) begin
        buffer_state_q[offer_buffer_q] <= BUFFER_EMPTY;
      end
      if (withdraw_drop_other) begin
        buffer_state_q[other_buffer] <= BUFFER_EMPTY;
      end
      if (commit) begin
        buffer_state_q[commit_target] <= commit_failed ? BUFFER_FULL : BUFFER_FILLING;
        buffer_stream_q[commit_target] <= STREAM_W'(commit_select);
        buffer_entry_q[commit_target] <= commit_entry;
        buffer_r_q[commit_target] <= fill_r_q[commit_select];
        buffer_last_q[commit_target] <= commit_last;
        buffer_err_q[commit_target] <= commit_failed ? commit_err : ERR_NONE;
        buffer_first_q <= (buffer_state_q[!commit_target] != BUFFER_EMPTY) ? !commit_target
            : commit_target;
      end
    end
  end

  // offer sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_state_q        <= OFFER_NONE;
      offer_buffer_q       <= 1'b0;
      offer_entry_q        <= 1'b0;
      offer_q              <= '0;
      offer_job_q          <= '0;
      offer_counter_q      <= '0;
      offer_candidate_q    <= '0;
      offer_counter_next_q <= '0;
    end else begin
      case (offer_state_q)
        OFFER_NONE: begin
          if (|buffer_offerable) begin
            offer_state_q <= OFFER_PREPARE;
            offer_buffer_q <= offer_choice;
            offer_entry_q <= buffer_entry_q[offer_choice];
            offer_counter_q <= p_counter_q[choice_select];
            offer_q <= '{
                stream: buffer_stream_q[offer_choice],
                r: buffer_r_q[offer_choice],
                last: buffer_last_q[offer_choice],
                err: offer_err,
                n_cells: offer_record.shape.n_cells,
                frame: offer_record.frame
            };
            offer_job_q <= '{
                n_cells: offer_record.shape.n_cells,
                n_d: offer_record.shape.n_d,
                generator: offer_record.generator,
                cols: offer_record.shape.cols,
                n_r: offer_record.shape.n_r,
                stride: offer_record.shape.rows,
                shift: '0
            };
          end
        end
        OFFER_PREPARE: begin
          offer_state_q <= OFFER_SHIFT;
          offer_candidate_q[0] <= p_candidate(offer_counter_q, offer_job_q.n_d);
          offer_candidate_q[1] <= p_candidate(offer_counter_q + P_COUNTER_W'(1), offer_job_q.n_d);
        end
        OFFER_SHIFT: begin
          offer_state_q <= OFFER_OPEN;
          offer_job_q.shift <= candidate_kept_first ? offer_candidate_q[0] : offer_candidate_q[1];
          offer_counter_next_q <= offer_counter_q
              + (candidate_kept_first ? P_COUNTER_W'(1) : P_COUNTER_W'(2));
        end
        OFFER_OPEN: begin
          if (withdraw) begin
            offer_state_q <= OFFER_NONE;
          end else if (cellin_tdi_offer_take) begin
            offer_state_q <= OFFER_LOCKED;
          end
          if (outcome_now) begin
            offer_state_q <= return_now ? OFFER_OPEN : OFFER_NONE;
          end
        end
        OFFER_LOCKED: begin
          if (outcome_now) begin
            offer_state_q <= return_now ? OFFER_OPEN : OFFER_NONE;
          end
        end
        default: offer_state_q <= OFFER_NONE;
      endcase
    end
  end

  assign tdi_cellin_offer_valid = (offer_state_q == OFFER_OPEN) || (offer_state_q == OFFER_LOCKED);
  assign tdi_cellin_offer = offer_q;

  // read-out start, banks and block events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_start_q      <= 1'b0;
      readout_buffer_q     <= 1'b0;
      readout_job_q        <= '0;
      bank_take_q          <= '0;
      bank_release_q       <= '0;
      block_event_q        <= 1'b0;
      block_event_stream_q <= '0;
    end else begin
      readout_start_q <= admit_now;
      if (admit_now) begin
        readout_buffer_q <= offer_buffer_q;
        readout_job_q    <= offer_job_q;
      end

      bank_take_q <= '{
          valid: take_blocks_valid,
          code_slot: take_blocks_block.frame.code_slot,
          code_bank: take_blocks_block.frame.code_bank,
          table_set: take_blocks_block.frame.table_set,
          table_bank: take_blocks_block.frame.table_bank
      };
      bank_release_q <= '{
          valid: leave_now && offer_q.last,
          code_slot: offer_q.frame.code_slot,
          code_bank: offer_q.frame.code_bank,
          table_set: offer_q.frame.table_set,
          table_bank: offer_q.frame.table_bank
      };
      block_event_q <= leave_now && offer_q.last;
      block_event_stream_q <= offer_q.stream;
    end
  end

  assign blocks_readout_start = readout_start_q;
  assign blocks_readout_buffer = readout_buffer_q;
  assign blocks_readout_job = readout_job_q;
  assign tdi_regs_bank_take = bank_take_q;
  assign tdi_regs_bank_release = bank_release_q;

  // error events, queued because up to three come in one cycle
  assign take_err = take_blocks_valid && (take_blocks_block.err != ERR_NONE);
  assign write_err = write_blocks_done_valid && (write_blocks_done_err != ERR_NONE)
      && (entry_state_q[write_select][write_blocks_done_entry] == ENTRY_PENDING);
  assign fill_err = fill_done_accept && (fill_blocks_done_err != ERR_NONE);

  assign err_push_valid = {fill_err, write_err, take_err};
  assign err_push[0] = '{stream: take_blocks_block.stream, err: take_blocks_block.err};
  assign err_push[1] = '{stream: write_blocks_done_stream, err: write_blocks_done_err};
  assign err_push[2] = '{
          stream: buffer_stream_q[fill_blocks_done_buffer],
          err: fill_blocks_done_err
      };
  assign err_pop = (err_queue_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_queue_q       <= '0;
      err_queue_head_q  <= '0;
      err_queue_count_q <= '0;
      err_event_q       <= 1'b0;
      err_event_data_q  <= '0;
    end else begin
      logic [ERR_QUEUE_W:0] pushed;
      pushed = '0;
      for (int unsigned i = 0; i < 3; i++) begin
        if (err_push_valid[i]) begin
          err_queue_q[ERR_QUEUE_W'(err_queue_head_q+ERR_QUEUE_W'(err_queue_count_q)+pushed[ERR_QUEUE_W-1:0])] <= err_push[i];
          pushed = pushed + 1'b1;
        end
      end
      err_queue_count_q <= err_queue_count_q + pushed - (err_pop ? (ERR_QUEUE_W + 1)'(1) : '0);
      err_event_q <= err_pop;
      if (err_pop) begin
        err_event_data_q <= err_queue_q[err_queue_head_q];
        err_queue_head_q <= err_queue_head_q + 1'b1;
      end
    end
  end

  assign tdi_regs_evt = '{
          block_valid: block_event_q,
          block_stream: block_event_stream_q,
          err_valid: err_event_q,
          err_stream: err_event_data_q.stream,
          err: err_event_data_q.err
      };

endmodule
