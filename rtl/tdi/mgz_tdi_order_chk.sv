// Entry, buffer, order and shift checks of the deinterleaver's control, seen
// at the ports of mgz_tdi_blocks only. The unit's bound checker instantiates
// this module in simulation, and the formal harness instantiates it directly.
module mgz_tdi_order_chk
  import mgz_pkg::*;
  import mgz_tdi_pkg::*;
#(
    parameter  int unsigned STREAMS      = 8,
    localparam int unsigned STREAM_IDX_W = (STREAMS > 1) ? $clog2(STREAMS) : 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             take_blocks_valid,
    input mgz_tdi_block_t                   take_blocks_block,
    input logic              [ STREAMS-1:0] blocks_take_entry,
    input logic              [ STREAMS-1:0] tdi_cellin_ti_free,
    input logic                             write_blocks_done_valid,
    input logic              [STREAM_W-1:0] write_blocks_done_stream,
    input logic                             write_blocks_done_entry,
    input mgz_frame_err_e                   write_blocks_done_err,
    input logic              [ STREAMS-1:0] pool_tdi_stream_room,
    input logic                             blocks_fill_valid,
    input mgz_tdi_fill_job_t                blocks_fill_job,
    input logic                             fill_blocks_ready,
    input logic                             blocks_fill_drop,
    input logic                             blocks_fill_drop_buffer,
    input logic                             fill_blocks_done_valid,
    input logic                             fill_blocks_done_buffer,
    input mgz_frame_err_e                   fill_blocks_done_err,
    input logic                             tdi_cellin_offer_valid,
    input mgz_tdi_offer_t                   tdi_cellin_offer,
    input logic                             cellin_tdi_offer_take,
    input logic                             cellin_tdi_offer_done,
    input mgz_tdi_outcome_e                 cellin_tdi_offer_outcome,
    input logic                             blocks_readout_start,
    input logic                             blocks_readout_buffer,
    input mgz_tdi_addr_job_t                blocks_readout_job,
    input logic                             readout_blocks_done_valid,
    input logic                             readout_blocks_done_buffer,
    input mgz_bank_use_t                    tdi_regs_bank_take,
    input mgz_bank_use_t                    tdi_regs_bank_release,
    input mgz_tdi_evt_t                     tdi_regs_evt
);

  localparam int unsigned SLOT_W = 2;
  localparam int unsigned WRITES = TDI_ENTRIES * STREAMS;
  localparam int unsigned WRITE_IDX_W = $clog2(WRITES);
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITES + 1);

  // a TI block as the checker keeps it; slot 0 of a stream is its oldest
  typedef struct packed {
    mgz_tdi_block_t block;
    logic written;
    mgz_frame_err_e write_err;
  } record_t;

  // one FEC block, named by its stream, TI buffer entry and number
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic entry;
    logic [TDI_NFEC_W-1:0] r;
  } fec_key_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic entry;
  } write_key_t;

  // N_d of a cell count, the smallest width that holds it
  function automatic logic [TDI_ND_W-1:0] width_of(input logic [TDI_CELLS_W-1:0] n_cells);
    logic [TDI_ND_W-1:0] width;
    width = TDI_ND_W'(TDI_ND_MAX);
    for (int i = TDI_ND_MAX - 1; i >= int'(TDI_ND_MIN); i--) begin
      if (32'(n_cells) <= (32'd1 << i)) width = TDI_ND_W'(i);
    end
    return width;
  endfunction

  // P candidate k: the N_d-bit reversal of k
  function automatic logic [TDI_CELLS_W-1:0] reversal(input logic [TDI_CELLS_W-1:0] count,
                                                      input logic [TDI_ND_W-1:0] width);
    logic [TDI_CELLS_W-1:0] result;
    result = '0;
    for (int j = 0; j < TDI_ND_MAX; j++) begin
      if (j < int'(width)) result[j] = count[int'(width)-1-j];
    end
    return result;
  endfunction

  // the bank fields of a frame, as the registers count them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mgz_bank_use_t bank_use(input mgz_tdi_frame_t frame);
    mgz_bank_use_t use_;
    use_.valid = 1'b1;
    use_.code_slot = frame.code_slot;
    use_.code_bank = frame.code_bank;
    use_.table_set = frame.table_set;
    use_.table_bank = frame.table_bank;
    return use_;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic failed(input record_t record);
    return (record.block.err != ERR_NONE) || (record.written && (record.write_err != ERR_NONE));
  endfunction

  // state kept per stream
  record_t [STREAMS-1:0][TDI_ENTRIES-1:0] record_q;
  logic [STREAMS-1:0][SLOT_W-1:0] held_q;
  logic [STREAMS-1:0] next_entry_q;
  logic [STREAMS-1:0][TDI_NFEC_W-1:0] leave_r_q;
  logic [STREAMS-1:0][TDI_CELLS_W-1:0] p_count_q;
  logic [STREAMS-1:0][SLOT_W-1:0] fill_slot_q;
  logic [STREAMS-1:0][TDI_NFEC_W-1:0] fill_r_q;

  // state kept per FEC buffer
  logic [TDI_FEC_BUFFERS-1:0] open_q;
  logic [TDI_FEC_BUFFERS-1:0] full_q;
  logic [TDI_FEC_BUFFERS-1:0] read_error_q;
  logic [TDI_FEC_BUFFERS-1:0] reading_q;
  fec_key_t [TDI_FEC_BUFFERS-1:0] content_q;
  logic open_older_q;
  logic reading_older_q;

  // accepted TI blocks still to be written, in take order
  write_key_t [WRITES-1:0] write_queue_q;
  logic [WRITE_COUNT_W-1:0] write_count_q;

  // offer, lock and admission
  logic offer_valid_q;
  mgz_tdi_offer_t offer_q;
  logic offer_ended_q;
  logic offer_locked_q;
  logic offer_room_q;
  logic admit_due_q;
  fec_key_t admit_key_q;
  mgz_tdi_addr_job_t admit_job_q;

  // bank and block events one cycle late at most
  logic bank_take_due_q;
  mgz_tdi_frame_t bank_take_frame_q;
  logic block_end_due_q;
  logic [STREAM_W-1:0] block_end_stream_q;
  logic release_due_q;
  mgz_tdi_frame_t release_frame_q;

  // events at the ports
  logic [STREAM_IDX_W-1:0] take_stream;
  logic [STREAM_IDX_W-1:0] offer_stream;
  logic [STREAM_IDX_W-1:0] job_stream;
  logic [STREAM_IDX_W-1:0] withdraw_stream;
  logic fill_handover;
  logic leave;
  logic admit;
  logic withdrawn;

  assign take_stream = STREAM_IDX_W'(take_blocks_block.stream);
  assign offer_stream = STREAM_IDX_W'(tdi_cellin_offer.stream);
  assign job_stream = STREAM_IDX_W'(blocks_fill_job.stream);
  assign withdraw_stream = STREAM_IDX_W'(offer_q.stream);
  assign fill_handover = blocks_fill_valid && fill_blocks_ready;
  assign leave = cellin_tdi_offer_done && (cellin_tdi_offer_outcome != TDI_RETURN);
  assign admit = cellin_tdi_offer_done && (cellin_tdi_offer_outcome == TDI_ADMIT);
  assign withdrawn = offer_valid_q && !offer_ended_q && !tdi_cellin_offer_valid;

  // the stream on offer: its head TI block, the FEC block due to leave and its shift
  record_t head;
  logic offer_held;
  logic offer_last;
  fec_key_t offer_key;
  logic [TDI_ND_W-1:0] offer_width;
  logic [TDI_CELLS_W-1:0] candidate_first;
  logic [TDI_CELLS_W-1:0] candidate_second;
  logic first_below;
  logic [TDI_CELLS_W-1:0] shift;
  logic [TDI_CELLS_W-1:0] shift_step;
  mgz_tdi_addr_job_t admit_job;
  logic offer_buffered_ok;
  logic offer_buffered_error;
  logic offer_fields;
  logic offer_error;

  always_comb begin
    head = record_q[offer_stream][0];
    offer_held = (32'(tdi_cellin_offer.stream) < STREAMS) && (held_q[offer_stream] != '0);
    offer_last = 32'(leave_r_q[offer_stream]) + 1 == 32'(head.block.shape.n_fec);
    offer_key.stream = tdi_cellin_offer.stream;
    offer_key.entry = head.block.entry;
    offer_key.r = leave_r_q[offer_stream];

    offer_width = width_of(head.block.shape.n_cells);
    candidate_first = reversal(p_count_q[offer_stream], offer_width);
    candidate_second = reversal(p_count_q[offer_stream] + 1'b1, offer_width);
    first_below = candidate_first < head.block.shape.n_cells;
    shift = first_below ? candidate_first : candidate_second;
    shift_step = first_below ? TDI_CELLS_W'(1) : TDI_CELLS_W'(2);

    admit_job.n_cells = head.block.shape.n_cells;
    admit_job.n_d = offer_width;
    admit_job.generator = head.block.generator;
    admit_job.cols = head.block.shape.cols;
    admit_job.n_r = head.block.shape.n_r;
    admit_job.stride = head.block.shape.rows;
    admit_job.shift = shift;

    offer_buffered_ok = 1'b0;
    offer_buffered_error = 1'b0;
    for (int b = 0; b < TDI_FEC_BUFFERS; b++) begin
      if (full_q[b] && (content_q[b] == offer_key)) begin
        if (read_error_q[b]) offer_buffered_error = 1'b1;
        else offer_buffered_ok = 1'b1;
      end
    end

    offer_fields = offer_held && (tdi_cellin_offer.r == leave_r_q[offer_stream]) &&
        (tdi_cellin_offer.last == offer_last) &&
        (tdi_cellin_offer.n_cells == head.block.shape.n_cells) &&
        (tdi_cellin_offer.frame == head.block.frame);

    // a refused or failed TI block passes its error on; a written one must
    // hold the FEC block in a buffer, filled with or without a read error
    if (head.block.err != ERR_NONE) begin
      offer_error = tdi_cellin_offer.err == head.block.err;
    end else if (!head.written) begin
      offer_error = 1'b0;
    end else if (head.write_err != ERR_NONE) begin
      offer_error = tdi_cellin_offer.err == head.write_err;
    end else if (tdi_cellin_offer.err == ERR_NONE) begin
      offer_error = offer_buffered_ok;
    end else begin
      offer_error = (tdi_cellin_offer.err == ERR_DDR_READ) && offer_buffered_error;
    end
  end

  // where a stream's next fill must read: its next FEC block in order, past
  // FEC blocks of failed TI blocks, which take a buffer with no read
  logic [SLOT_W-1:0] fill_slot;
  logic [TDI_NFEC_W-1:0] fill_r;
  record_t fill_record;
  logic fill_in_order;
  fec_key_t fill_key;

  always_comb begin
    if (withdrawn && (withdraw_stream == job_stream)) begin
      fill_slot = '0;
      fill_r = leave_r_q[job_stream];
    end else begin
      fill_slot = fill_slot_q[job_stream];
      fill_r = fill_r_q[job_stream];
    end
    for (int k = 0; k < TDI_ENTRIES; k++) begin
      if ((32'(fill_slot) == k) && (32'(held_q[job_stream]) > k) && failed(
              record_q[job_stream][k]
          )) begin
        fill_slot = SLOT_W'(k + 1);
        fill_r = '0;
      end
    end
    fill_record = record_q[job_stream][fill_slot[0]];
    fill_in_order = (32'(blocks_fill_job.stream) < STREAMS) &&
        (32'(fill_slot) < 32'(held_q[job_stream])) && fill_record.written &&
        !failed(fill_record) && (blocks_fill_job.r == fill_r) &&
        (blocks_fill_job.shape == fill_record.block.shape);
    fill_key.stream = blocks_fill_job.stream;
    fill_key.entry = fill_record.block.entry;
    fill_key.r = fill_r;
  end

  // take checks
  logic take_in_turn;
  logic take_buffers_clear;

  always_comb begin
    take_in_turn = (32'(take_blocks_block.stream) < STREAMS) &&
        (held_q[take_stream] < SLOT_W'(TDI_ENTRIES)) &&
        (take_blocks_block.entry == next_entry_q[take_stream]);
    take_buffers_clear = 1'b1;
    for (int b = 0; b < TDI_FEC_BUFFERS; b++) begin
      if (open_q[b] && (content_q[b].stream == take_blocks_block.stream) &&
          (content_q[b].entry == take_blocks_block.entry)) begin
        take_buffers_clear = 1'b0;
      end
    end
  end

  // write order and buffer checks
  logic write_in_order;
  logic write_error_known;
  logic fill_buffer_idle;
  logic fill_done_open;
  logic drop_not_reading;
  logic start_in_turn;
  logic start_buffer;
  logic start_job;
  logic start_shift;
  fec_key_t start_key;
  mgz_tdi_addr_job_t start_expected;
  logic readout_done_reading;
  logic [TDI_FEC_BUFFERS-1:0] open_held;
  logic [TDI_FEC_BUFFERS-1:0] vacating;
  logic [TDI_FEC_BUFFERS-1:0] withdraw_dropped;

  always_comb begin
    write_in_order = (write_count_q != '0) &&
        (write_queue_q[0].stream == write_blocks_done_stream) &&
        (write_queue_q[0].entry == write_blocks_done_entry);
    write_error_known = (write_blocks_done_err == ERR_NONE) ||
        (write_blocks_done_err == ERR_CELL_READ) || (write_blocks_done_err == ERR_DDR_WRITE);

    // a buffer empties when its fill is dropped, when its stream's offer is
    // withdrawn, or when the FEC block in it leaves without admission; a
    // withdrawal drops every fill of the stream still running
    for (int b = 0; b < TDI_FEC_BUFFERS; b++) begin
      vacating[b] = (blocks_fill_drop && (32'(blocks_fill_drop_buffer) == b)) ||
          (withdrawn && (open_q[b] || full_q[b]) && (content_q[b].stream == offer_q.stream)) ||
          (leave && !admit && full_q[b] && (content_q[b] == offer_key));
      withdraw_dropped[b] = !(withdrawn && open_q[b] && (content_q[b].stream == offer_q.stream)) ||
          (blocks_fill_drop && (32'(blocks_fill_drop_buffer) == b));
    end
    fill_buffer_idle = !reading_q[blocks_fill_job.buffer] &&
        (!(open_q[blocks_fill_job.buffer] || full_q[blocks_fill_job.buffer]) ||
         vacating[blocks_fill_job.buffer]);
    fill_done_open = open_q[fill_blocks_done_buffer] &&
        !(open_q[!fill_blocks_done_buffer] && (open_older_q != fill_blocks_done_buffer)) &&
        ((fill_blocks_done_err == ERR_NONE) || (fill_blocks_done_err == ERR_DDR_READ));
    drop_not_reading = !reading_q[blocks_fill_drop_buffer];

    start_in_turn = admit || admit_due_q;
    start_key = admit_due_q ? admit_key_q : offer_key;
    start_expected = admit_due_q ? admit_job_q : admit_job;
    start_buffer = full_q[blocks_readout_buffer] && !read_error_q[blocks_readout_buffer] &&
        !open_q[blocks_readout_buffer] && !reading_q[blocks_readout_buffer] &&
        (content_q[blocks_readout_buffer] == start_key);
    start_job = (blocks_readout_job.n_cells == start_expected.n_cells) &&
        (blocks_readout_job.n_d == start_expected.n_d) &&
        (blocks_readout_job.generator == start_expected.generator) &&
        (blocks_readout_job.cols == start_expected.cols) &&
        (blocks_readout_job.n_r == start_expected.n_r) &&
        (blocks_readout_job.stride == start_expected.stride);
    start_shift = blocks_readout_job.shift == start_expected.shift;
    readout_done_reading = reading_q[readout_blocks_done_buffer] &&
        !(reading_q[!readout_blocks_done_buffer] &&
          (reading_older_q != readout_blocks_done_buffer));

    // a buffer being filled holds a FEC block of a TI block still held
    for (int b = 0; b < TDI_FEC_BUFFERS; b++) begin
      open_held[b] = 1'b0;
      for (int k = 0; k < TDI_ENTRIES; k++) begin
        if ((32'(content_q[b].stream) < STREAMS) &&
            (32'(held_q[STREAM_IDX_W'(content_q[b].stream)]) > k) &&
            (record_q[STREAM_IDX_W'(content_q[b].stream)][k].block.entry == content_q[b].entry)) begin
          open_held[b] = 1'b1;
        end
      end
    end
  end

  // offer lock and withdrawal
  logic offer_stable;
  logic offer_take_legal;
  logic offer_done_legal;
  logic offer_ended;

  assign offer_ended = leave;
  assign offer_stable = tdi_cellin_offer == offer_q;
  assign offer_take_legal = tdi_cellin_offer_valid && !offer_locked_q;
  assign offer_done_legal = tdi_cellin_offer_valid && (offer_locked_q || cellin_tdi_offer_take) &&
      (cellin_tdi_offer_outcome != mgz_tdi_outcome_e'(2'd3)) &&
      ((cellin_tdi_offer_outcome != TDI_ADMIT) || (tdi_cellin_offer.err == ERR_NONE));

  // bank and block events
  logic block_end;
  logic bank_take_matches;
  logic release_matches;
  logic block_event_matches;

  assign block_end = leave && offer_held && offer_last;

  always_comb begin
    bank_take_matches = (bank_take_due_q || take_blocks_valid) &&
        (tdi_regs_bank_take ==
         bank_use(bank_take_due_q ? bank_take_frame_q : take_blocks_block.frame));
    release_matches = (release_due_q || block_end) &&
        (tdi_regs_bank_release == bank_use(release_due_q ? release_frame_q : head.block.frame));
    block_event_matches = (block_end_due_q || block_end) &&
        (tdi_regs_evt.block_stream ==
         (block_end_due_q ? block_end_stream_q : tdi_cellin_offer.stream));
  end

  // next state
  record_t [STREAMS-1:0][TDI_ENTRIES-1:0] record_next;
  logic [STREAMS-1:0][SLOT_W-1:0] held_next;
  logic [STREAMS-1:0] next_entry_next;
  logic [STREAMS-1:0][TDI_NFEC_W-1:0] leave_r_next;
  logic [STREAMS-1:0][TDI_CELLS_W-1:0] p_count_next;
  logic [STREAMS-1:0][SLOT_W-1:0] fill_slot_next;
  logic [STREAMS-1:0][TDI_NFEC_W-1:0] fill_r_next;
  write_key_t [WRITES-1:0] write_queue_next;
  logic [WRITE_COUNT_W-1:0] write_count_next;

  always_comb begin
    record_next = record_q;
    held_next = held_q;
    next_entry_next = next_entry_q;
    leave_r_next = leave_r_q;
    p_count_next = p_count_q;
    fill_slot_next = fill_slot_q;
    fill_r_next = fill_r_q;

    for (int s = 0; s < STREAMS; s++) begin
      // write done
      if (write_blocks_done_valid && (32'(write_blocks_done_stream) == s)) begin
        for (int k = 0; k < TDI_ENTRIES; k++) begin
          if ((32'(held_q[s]) > k) && !record_q[s][k].written && (record_q[s][k].block.err == ERR_NONE) &&
              (record_q[s][k].block.entry == write_blocks_done_entry)) begin
            record_next[s][k].written   = 1'b1;
            record_next[s][k].write_err = write_blocks_done_err;
          end
        end
      end

      // withdrawal sends the next fill back to the FEC block due to leave
      if (withdrawn && (32'(withdraw_stream) == s)) begin
        fill_slot_next[s] = '0;
        fill_r_next[s]    = leave_r_q[s];
      end

      // fill handed over
      if (fill_handover && (32'(job_stream) == s) && (32'(fill_slot) < TDI_ENTRIES)) begin
        if (32'(fill_r) + 1 >= 32'(fill_record.block.shape.n_fec)) begin
          fill_slot_next[s] = fill_slot + 1'b1;
          fill_r_next[s]    = '0;
        end else begin
          fill_slot_next[s] = fill_slot;
          fill_r_next[s]    = fill_r + 1'b1;
        end
      end

      // a FEC block leaves; the last one of its TI block frees the entry
      if (leave && offer_held && (32'(offer_stream) == s)) begin
        p_count_next[s] = p_count_q[s] + shift_step;
        if (offer_last) begin
          record_next[s][0] = record_next[s][1];
          held_next[s] = held_q[s] - 1'b1;
          leave_r_next[s] = '0;
          p_count_next[s] = '0;
          if (fill_slot_next[s] != '0) begin
            fill_slot_next[s] = fill_slot_next[s] - 1'b1;
          end else begin
            fill_r_next[s] = '0;
          end
        end else begin
          leave_r_next[s] = leave_r_q[s] + 1'b1;
        end
      end

      // take
      if (take_blocks_valid && (32'(take_stream) == s) && (held_next[s] < SLOT_W'(TDI_ENTRIES))) begin
        record_next[s][held_next[s][0]].block = take_blocks_block;
        record_next[s][held_next[s][0]].written = 1'b0;
        record_next[s][held_next[s][0]].write_err = ERR_NONE;
        held_next[s] = held_next[s] + 1'b1;
        next_entry_next[s] = !next_entry_q[s];
      end
    end

    write_queue_next = write_queue_q;
    write_count_next = write_count_q;
    if (write_blocks_done_valid && (write_count_q != '0)) begin
      for (int i = 0; i + 1 < WRITES; i++) write_queue_next[i] = write_queue_q[i+1];
      write_count_next = write_count_q - 1'b1;
    end
    if (take_blocks_valid && (take_blocks_block.err == ERR_NONE) &&
        (32'(write_count_next) < WRITES)) begin
      write_queue_next[WRITE_IDX_W'(write_count_next)].stream = take_blocks_block.stream;
      write_queue_next[WRITE_IDX_W'(write_count_next)].entry = take_blocks_block.entry;
      write_count_next = write_count_next + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
      held_q <= '0;
      next_entry_q <= '0;
      leave_r_q <= '0;
      p_count_q <= '0;
      fill_slot_q <= '0;
      fill_r_q <= '0;
      write_queue_q <= '0;
      write_count_q <= '0;
    end else begin
      record_q <= record_next;
      held_q <= held_next;
      next_entry_q <= next_entry_next;
      leave_r_q <= leave_r_next;
      p_count_q <= p_count_next;
      fill_slot_q <= fill_slot_next;
      fill_r_q <= fill_r_next;
      write_queue_q <= write_queue_next;
      write_count_q <= write_count_next;
    end
  end

  // buffers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      full_q <= '0;
      read_error_q <= '0;
      reading_q <= '0;
      content_q <= '0;
      open_older_q <= 1'b0;
      reading_older_q <= 1'b0;
    end else begin
      if (fill_blocks_done_valid) begin
        open_q[fill_blocks_done_buffer] <= 1'b0;
        full_q[fill_blocks_done_buffer] <= 1'b1;
        read_error_q[fill_blocks_done_buffer] <= fill_blocks_done_err != ERR_NONE;
      end
      for (int b = 0; b < TDI_FEC_BUFFERS; b++) begin
        if (vacating[b]) begin
          open_q[b] <= 1'b0;
          full_q[b] <= 1'b0;
        end
      end
      if (fill_handover) begin
        open_q[blocks_fill_job.buffer] <= 1'b1;
        full_q[blocks_fill_job.buffer] <= 1'b0;
        content_q[blocks_fill_job.buffer] <= fill_key;
        if (!open_q[!blocks_fill_job.buffer] || (fill_blocks_done_valid &&
            (fill_blocks_done_buffer != blocks_fill_job.buffer))) begin
          open_older_q <= blocks_fill_job.buffer;
        end
      end else if (fill_blocks_done_valid) begin
        open_older_q <= !fill_blocks_done_buffer;
      end
      if (readout_blocks_done_valid) begin
        reading_q[readout_blocks_done_buffer] <= 1'b0;
        reading_older_q <= !readout_blocks_done_buffer;
      end
      if (blocks_readout_start) begin
        reading_q[blocks_readout_buffer] <= 1'b1;
        full_q[blocks_readout_buffer] <= 1'b0;
        if (!reading_q[!blocks_readout_buffer] || (readout_blocks_done_valid &&
            (readout_blocks_done_buffer != blocks_readout_buffer))) begin
          reading_older_q <= blocks_readout_buffer;
        end
      end
    end
  end

  // offer and admission
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_q <= '0;
      offer_ended_q <= 1'b0;
      offer_locked_q <= 1'b0;
      offer_room_q <= 1'b0;
      admit_due_q <= 1'b0;
      admit_key_q <= '0;
      admit_job_q <= '0;
      bank_take_due_q <= 1'b0;
      bank_take_frame_q <= '0;
      block_end_due_q <= 1'b0;
      block_end_stream_q <= '0;
      release_due_q <= 1'b0;
      release_frame_q <= '0;
    end else begin
      offer_valid_q <= tdi_cellin_offer_valid;
      offer_q <= tdi_cellin_offer;
      offer_ended_q <= offer_ended;
      offer_locked_q <= (offer_locked_q || cellin_tdi_offer_take) && !cellin_tdi_offer_done;
      offer_room_q <= pool_tdi_stream_room[offer_stream];
      admit_due_q <= admit && (admit_due_q || !blocks_readout_start);
      if (admit) begin
        admit_key_q <= offer_key;
        admit_job_q <= admit_job;
      end
      bank_take_due_q <= take_blocks_valid && (bank_take_due_q || !tdi_regs_bank_take.valid);
      if (take_blocks_valid) bank_take_frame_q <= take_blocks_block.frame;
      block_end_due_q <= block_end && (block_end_due_q || !tdi_regs_evt.block_valid);
      release_due_q   <= block_end && (release_due_q || !tdi_regs_bank_release.valid);
      if (block_end) begin
        block_end_stream_q <= tdi_cellin_offer.stream;
        release_frame_q    <= head.block.frame;
      end
    end
  end

  // properties, as one clocked expression each for the proofs and as
  // implications for the simulator
`ifdef FORMAL
  a_take_in_turn :
  assert property (@(posedge clk) !rst_n || !take_blocks_valid || take_in_turn);
  a_take_buffers_clear :
  assert property (@(posedge clk) !rst_n || !take_blocks_valid || take_buffers_clear);
  a_write_in_order :
  assert property (@(posedge clk) !rst_n || !write_blocks_done_valid || (write_in_order && write_error_known));
  a_fill_in_order :
  assert property (@(posedge clk) !rst_n || !fill_handover || fill_in_order);
  a_fill_buffer_idle :
  assert property (@(posedge clk) !rst_n || !fill_handover || fill_buffer_idle);
  a_fill_done_open :
  assert property (@(posedge clk) !rst_n || !fill_blocks_done_valid || fill_done_open);
  a_drop_not_reading :
  assert property (@(posedge clk) !rst_n || !blocks_fill_drop || drop_not_reading);
  a_offer_fields :
  assert property (@(posedge clk) !rst_n || !tdi_cellin_offer_valid || offer_fields);
  a_offer_error :
  assert property (@(posedge clk) !rst_n || !tdi_cellin_offer_valid || offer_error);
  a_offer_stable :
  assert property (@(posedge clk) !rst_n || !(tdi_cellin_offer_valid && offer_valid_q && !offer_ended_q) || offer_stable);
  a_offer_kept_locked :
  assert property (@(posedge clk) !rst_n || !offer_locked_q || tdi_cellin_offer_valid);
  a_withdraw_without_room :
  assert property (@(posedge clk) !rst_n || !withdrawn || !offer_room_q);
  a_offer_take :
  assert property (@(posedge clk) !rst_n || !cellin_tdi_offer_take || offer_take_legal);
  a_offer_done :
  assert property (@(posedge clk) !rst_n || !cellin_tdi_offer_done || offer_done_legal);
  a_start_admitted :
  assert property (@(posedge clk) !rst_n || !blocks_readout_start || start_in_turn);
  a_start_due :
  assert property (@(posedge clk) !rst_n || !admit_due_q || blocks_readout_start);
  a_start_buffer :
  assert property (@(posedge clk) !rst_n || !blocks_readout_start || start_buffer);
  a_start_job :
  assert property (@(posedge clk) !rst_n || !blocks_readout_start || start_job);
  a_start_shift :
  assert property (@(posedge clk) !rst_n || !blocks_readout_start || start_shift);
  a_readout_done_reading :
  assert property (@(posedge clk) !rst_n || !readout_blocks_done_valid || readout_done_reading);
  a_withdraw_drops :
  assert property (@(posedge clk) !rst_n || (withdraw_dropped == '1));
  a_open_fill_held :
  assert property (@(posedge clk) !rst_n || ((open_q & ~open_held) == '0));
  a_bank_take :
  assert property (@(posedge clk) !rst_n || !tdi_regs_bank_take.valid || bank_take_matches);
  a_bank_take_due :
  assert property (@(posedge clk) !rst_n || !bank_take_due_q || tdi_regs_bank_take.valid);
  a_bank_release :
  assert property (@(posedge clk) !rst_n || !tdi_regs_bank_release.valid || release_matches);
  a_bank_release_due :
  assert property (@(posedge clk) !rst_n || !release_due_q || tdi_regs_bank_release.valid);
  a_block_event :
  assert property (@(posedge clk) !rst_n || !tdi_regs_evt.block_valid || block_event_matches);
  a_block_event_due :
  assert property (@(posedge clk) !rst_n || !block_end_due_q || tdi_regs_evt.block_valid);
  a_error_event :
  assert property (@(posedge clk) !rst_n || !tdi_regs_evt.err_valid ||
                   ((tdi_regs_evt.err != ERR_NONE) && (32'(tdi_regs_evt.err_stream) < STREAMS)));
`else
  a_take_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n) take_blocks_valid |-> take_in_turn);
  a_take_buffers_clear :
  assert property (@(posedge clk) disable iff (!rst_n) take_blocks_valid |-> take_buffers_clear);
  a_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_blocks_done_valid |-> write_in_order && write_error_known);
  a_fill_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) fill_handover |-> fill_in_order);
  a_fill_buffer_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fill_handover |-> fill_buffer_idle);
  a_fill_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) fill_blocks_done_valid |-> fill_done_open);
  a_drop_not_reading :
  assert property (@(posedge clk) disable iff (!rst_n) blocks_fill_drop |-> drop_not_reading);
  a_offer_fields :
  assert property (@(posedge clk) disable iff (!rst_n) tdi_cellin_offer_valid |-> offer_fields);
  a_offer_error :
  assert property (@(posedge clk) disable iff (!rst_n) tdi_cellin_offer_valid |-> offer_error);
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tdi_cellin_offer_valid && offer_valid_q && !offer_ended_q |-> offer_stable);
  a_offer_kept_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cellin_tdi_offer_take || offer_locked_q) && !cellin_tdi_offer_done |=> tdi_cellin_offer_valid);
  a_withdraw_without_room :
  assert property (@(posedge clk) disable iff (!rst_n) withdrawn |-> !offer_room_q);
  a_offer_take :
  assert property (@(posedge clk) disable iff (!rst_n) cellin_tdi_offer_take |-> offer_take_legal);
  a_offer_done :
  assert property (@(posedge clk) disable iff (!rst_n) cellin_tdi_offer_done |-> offer_done_legal);
  a_start_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) blocks_readout_start |-> start_in_turn);
  a_start_due :
  assert property (@(posedge clk) disable iff (!rst_n) admit_due_q |-> blocks_readout_start);
  a_start_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) blocks_readout_start |-> start_buffer);
  a_start_job :
  assert property (@(posedge clk) disable iff (!rst_n) blocks_readout_start |-> start_job);
  a_start_shift :
  assert property (@(posedge clk) disable iff (!rst_n) blocks_readout_start |-> start_shift);
  a_readout_done_reading :
  assert property (@(posedge clk) disable iff (!rst_n)
    readout_blocks_done_valid |-> readout_done_reading);
  a_withdraw_drops :
  assert property (@(posedge clk) disable iff (!rst_n) withdraw_dropped == '1);
  a_open_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n) (open_q & ~open_held) == '0);
  a_bank_take :
  assert property (@(posedge clk) disable iff (!rst_n) tdi_regs_bank_take.valid |-> bank_take_matches);
  a_bank_take_due :
  assert property (@(posedge clk) disable iff (!rst_n) bank_take_due_q |-> tdi_regs_bank_take.valid);
  a_bank_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    tdi_regs_bank_release.valid |-> release_matches);
  a_bank_release_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_due_q |-> tdi_regs_bank_release.valid);
  a_block_event :
  assert property (@(posedge clk) disable iff (!rst_n) tdi_regs_evt.block_valid |-> block_event_matches);
  a_block_event_due :
  assert property (@(posedge clk) disable iff (!rst_n) block_end_due_q |-> tdi_regs_evt.block_valid);
  a_error_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    tdi_regs_evt.err_valid |-> (tdi_regs_evt.err != ERR_NONE) && (32'(tdi_regs_evt.err_stream) < STREAMS));
`endif

  // two consecutive P candidates never both reach N_cells, so the shift never
  // needs a third step
  a_shift_in_two :
  assert property (@(posedge clk) !rst_n || !(leave && offer_held && (head.block.err == ERR_NONE)) ||
                   first_below || (candidate_second < head.block.shape.n_cells));

  // a stream shows a free entry only when it holds fewer than two TI blocks,
  // and names the entry its TI blocks take in turn
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
`ifdef FORMAL
    a_free_entry :
    assert property (@(posedge clk) !rst_n || !tdi_cellin_ti_free[s] ||
                     (held_q[s] < SLOT_W'(TDI_ENTRIES)));
    a_entry_in_turn :
    assert property (@(posedge clk) !rst_n || (blocks_take_entry[s] == next_entry_q[s]));
`else
    a_free_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      tdi_cellin_ti_free[s] |-> held_q[s] < SLOT_W'(TDI_ENTRIES));
    a_entry_in_turn :
    assert property (@(posedge clk) disable iff (!rst_n) blocks_take_entry[s] == next_entry_q[s]);
`endif
  end

  // cases each bound must reach
  logic both_buffers_one_stream;

  assign both_buffers_one_stream = (open_q[0] || full_q[0]) && (open_q[1] || full_q[1]) &&
      (content_q[0].stream == content_q[1].stream);

  c_admit :
  cover property (@(posedge clk) rst_n && admit);
  c_admit_skip :
  cover property (@(posedge clk) rst_n && admit && !first_below);
  c_admit_second_block :
  cover property (@(posedge clk) rst_n && admit && (offer_key.entry != 1'b0) &&
                  (leave_r_q[offer_stream] != '0));
  c_withdraw :
  cover property (@(posedge clk) rst_n && withdrawn);
  c_withdraw_with_next_filled :
  cover property (@(posedge clk) rst_n && withdrawn && both_buffers_one_stream);
  c_both_buffers_one_stream :
  cover property (@(posedge clk) rst_n && both_buffers_one_stream);
  c_leave_refused :
  cover property (@(posedge clk) rst_n && leave && (tdi_cellin_offer.err != ERR_NONE) &&
                  (tdi_cellin_offer.err != ERR_DDR_READ));
  c_leave_read_error :
  cover property (@(posedge clk) rst_n && leave && (tdi_cellin_offer.err == ERR_DDR_READ));
  c_return :
  cover property (@(posedge clk) rst_n && cellin_tdi_offer_done &&
                  (cellin_tdi_offer_outcome == TDI_RETURN));
  c_two_streams_held :
  cover property (@(posedge clk) rst_n && (held_q[0] != '0) && (held_q[STREAMS-1] != '0));

endmodule
