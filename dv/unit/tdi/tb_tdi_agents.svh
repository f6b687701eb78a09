// knobs, set by the tests
int take_gap_max = 4;
int reserve_pct = 70;
int read_latency_min = 20;
int read_latency_max = 140;
int copy_gap_pct = 10;
int lane_take_pct = 60;
int lane_lock_max = 4;
int lane_return_pct = 5;
int lane_unroomed_take_pct = 0;
bit [STREAMS-1:0] lane_hold = '0;
int ready_pct = 80;
int room_flip_per_mille = 0;
bit [STREAMS-1:0] room = '1;
bit take_at_release = 1'b0;
bit reset_req = 1'b1;
longint last_progress = 0;
bit verbose = 1'b0;
int progress_every = 20000;
bit release_exact = 1'b0;

// scoreboard state
ti_blk take_q[$];
ti_blk take_wait;
int take_wait_cycles;
int take_gap;
bit take_want = 1'b0;
mgz_tdi_take_t take_desc;
int entry_next[STREAMS];
ti_blk taken[$];
ti_blk stream_q[STREAMS][$];
ti_blk bank_take_exp[$];
bit release_take_pending = 1'b0;
int release_take_misses = 0;

ti_blk copy_q[$];
int reserve_index;
ti_blk read_blk[$];
int read_first[$];
int read_count[$];
longint read_due[$];
int read_done;

bit locked = 1'b0;
mgz_tdi_offer_t locked_offer;
int lock_timer;
bit lane_want = 1'b0;
bit deciding = 1'b0;
bit prev_offer_valid = 1'b0;
bit [STREAMS-1:0] room_seen = '1;
bit [STREAMS-1:0] room_seen_before = '1;
mgz_tdi_offer_t prev_offer;
bit offer_change_allowed = 1'b0;
int withdrawals[STREAMS];
longint withdraw_cycle;
longint withdraw_bytes_read;

fec_exp cell_q[$];
int cell_stream_q[$];
int cell_pos;
longint fec_first_cycle[$];
longint fec_last_cycle[$];
int fec_cells[$];
longint cells_seen;

int evt_blocks[STREAMS];
int evt_errors[STREAMS][ERR_CODES];
int error_frames[STREAMS][ERR_CODES];
int admitted_count;
int dropped_count;
int returned_count;

assign pool_tdi_stream_room = room;
assign cellin_tdi_take_valid = take_want && rst_n && tdi_cellin_ti_free[take_desc.stream];
assign cellin_tdi_take = take_desc;
assign cellin_tdi_offer_take = lane_want && tdi_cellin_offer_valid;

function automatic int rand_range(int low, int high);
  if (high <= low) return low;
  return low + int'($urandom % (high - low + 1));
endfunction

function automatic bit chance(int percent);
  return int'($urandom % 100) < percent;
endfunction

// a stream's head TI block, whose FEC blocks are on offer in order
function automatic ti_blk head_of(int stream);
  if (stream_q[stream].size() == 0) return null;
  return stream_q[stream][0];
endfunction

// clears every agent and its expectations, as the reset clears the unit
task automatic clear_agents();
  take_wait = null;
  take_want <= 1'b0;
  take_gap = 0;
  for (int s = 0; s < STREAMS; s++) begin
    entry_next[s] = 0;
    stream_q[s].delete();
    withdrawals[s] = 0;
    evt_blocks[s]  = 0;
    for (int e = 0; e < ERR_CODES; e++) begin
      evt_errors[s][e]   = 0;
      error_frames[s][e] = 0;
    end
  end
  foreach (taken[i]) taken[i].answered = 1'b0;
  taken.delete();
  bank_take_exp.delete();
  copy_q.delete();
  reserve_index = 0;
  read_blk.delete();
  read_first.delete();
  read_count.delete();
  read_due.delete();
  read_done = 0;
  locked = 1'b0;
  lane_want = 1'b0;
  prev_offer_valid = 1'b0;
  offer_change_allowed = 1'b0;
  cell_q.delete();
  cell_stream_q.delete();
  cell_pos = 0;
endtask

// reset and take side of the cell input
always @(posedge clk) begin
  rst_n <= !reset_req;
  if (reset_req) begin
    clear_agents();
  end else begin
    if (release_take_pending) begin
      release_take_pending = 1'b0;
      if (!cellin_tdi_take_valid) begin
        release_take_misses++;
        error("no take in the first cycle after reset: ti_free was low");
      end
    end
    if (cellin_tdi_take_valid) begin
      take_want <= 1'b0;
      take_wait_cycles = 0;
      bank_take_exp.push_back(take_wait);
    end else if (take_wait != null && !take_want) begin
      take_wait_cycles++;
    end
    if (tdi_cellin_take_done) begin
      if (take_wait == null || (take_want && !cellin_tdi_take_valid)) begin
        error("take_done with no take");
      end else begin
        answer_take(take_wait);
        take_wait = null;
        take_gap  = rand_range(0, take_gap_max);
      end
    end else if (take_wait != null && !take_want && take_wait_cycles > TAKE_ANSWER_CYCLES) begin
      error($sformatf(
            "take of TI block %0d not answered in %0d cycles", take_wait.index, TAKE_ANSWER_CYCLES
            ));
      take_wait = null;
    end
    if (take_wait == null && !take_want && take_q.size() > 0) begin
      if (!rst_n && take_at_release || take_gap == 0) begin
        if (!rst_n) release_take_pending = 1'b1;
        present_take(take_q.pop_front());
      end else begin
        take_gap--;
      end
    end
  end
end

task automatic present_take(ti_blk blk);
  take_wait = blk;
  take_want <= 1'b1;
  take_desc <= blk.take;
  regs_tdi_cfg[blk.stream] <= blk.cfg;
  regs_tdi_gen_valid <= blk.gen_valid;
endtask

task automatic answer_take(ti_blk blk);
  bit expect_copy;
  expect_copy = blk.err == ERR_NONE;
  blk.answered = 1'b1;
  blk.entry = entry_next[blk.stream];
  entry_next[blk.stream] ^= 1;
  blk.base_bytes = longint'(blk.cfg.region_base) * TDI_REGION_UNIT_BYTES +
      longint'(blk.entry) * longint'(blk.cfg.region_size) * (TDI_REGION_UNIT_BYTES / 2);
  if (tdi_cellin_take_copy != expect_copy) begin
    error($sformatf(
          "TI block %0d: take answered with copy %0d, expected %0s",
          blk.index,
          tdi_cellin_take_copy,
          expect_copy ? "copy" : {"refusal ", err_name(
              blk.err
          )}
          ));
  end
  taken.push_back(blk);
  stream_q[blk.stream].push_back(blk);
  if (tdi_cellin_take_copy) begin
    copy_q.push_back(blk);
    if (blk.inject == INJECT_WRITE_ERROR)
      u_lpddr.inject_write_error(blk.base_bytes + blk.inject_arg);
    if (blk.inject == INJECT_READ_ERROR) u_lpddr.inject_read_error(blk.base_bytes + blk.inject_arg);
  end
endtask

// copy side: reservations against the room shown, in-order reads of random
// latency, every reserved beat delivered
always @(posedge clk) begin
  int inflight;
  int room_now;
  if (!rst_n || reset_req) begin
    cellin_tdi_copy_reserve <= 1'b0;
    cellin_tdi_copy_valid <= 1'b0;
    cellin_tdi_copy_error <= 1'b0;
    cellin_tdi_copy_last <= 1'b0;
  end else begin
    room_now = int'(tdi_cellin_copy_room);
    if (room_now > int'(TDI_TURN_BEATS)) error($sformatf("copy room %0d above the ring", room_now));
    inflight = cellin_tdi_copy_reserve ? int'(cellin_tdi_copy_beats) : 0;
    cellin_tdi_copy_reserve <= 1'b0;
    if (reserve_index < copy_q.size() && chance(reserve_pct)) begin
      ti_blk blk;
      int n;
      blk = copy_q[reserve_index];
      n   = rand_range(1, TDI_RESERVE_MAX);
      if (n > blk.reserve_limit - blk.reserved) n = blk.reserve_limit - blk.reserved;
      if (n > 0 && n <= room_now - inflight) begin
        cellin_tdi_copy_reserve <= 1'b1;
        cellin_tdi_copy_beats   <= TDI_RESERVE_W'(n);
        read_blk.push_back(blk);
        read_first.push_back(blk.reserved);
        read_count.push_back(n);
        read_due.push_back(longint'(cycle) + rand_range(read_latency_min, read_latency_max));
        blk.reserved += n;
      end
    end
    if (reserve_index < copy_q.size() && copy_q[reserve_index].reserved >=
        copy_q[reserve_index].reserve_limit)
      reserve_index++;

    cellin_tdi_copy_valid <= 1'b0;
    cellin_tdi_copy_error <= 1'b0;
    cellin_tdi_copy_last  <= 1'b0;
    if (read_blk.size() > 0 && read_due[0] <= longint'(cycle) && !chance(copy_gap_pct)) begin
      ti_blk blk;
      int beat;
      logic [AXI_DATA_W-1:0] data;
      bit beat_error;
      blk  = read_blk[0];
      beat = read_first[0] + read_done;
      for (int k = 0; k < CELLS_PER_BEAT; k++) begin
        int index;
        index = beat * CELLS_PER_BEAT + k;
        data[32*k+:32] = index < blk.cells.size() ? blk.cells[index] : 32'h0;
      end
      beat_error = blk.inject == INJECT_COPY_ERROR && beat == int'(blk.inject_arg);
      if (beat_error && !blk.cut) begin
        // the copy ends early, on a later beat, once the reserved beats are in
        blk.cut = 1'b1;
        blk.reserve_limit = blk.reserved > beat + 2 ? blk.reserved : beat + 2;
        if (blk.reserve_limit > blk.beats) blk.reserve_limit = blk.beats;
      end
      cellin_tdi_copy_valid <= 1'b1;
      cellin_tdi_copy_data  <= data;
      cellin_tdi_copy_error <= beat_error;
      cellin_tdi_copy_last  <= beat == blk.reserve_limit - 1;
      if (beat == blk.reserve_limit - 1) blk.copied = 1'b1;
      read_done++;
      if (read_done == read_count[0]) begin
        void'(read_blk.pop_front());
        void'(read_first.pop_front());
        void'(read_count.pop_front());
        void'(read_due.pop_front());
        read_done = 0;
      end
    end
  end
end

// any beat, cell, take or outcome counts as progress
always @(posedge clk) begin
  if (cellin_tdi_copy_valid || tdi_cellin_take_done || cellin_tdi_offer_done ||
      (tdi_cellin_cell_valid && cellin_tdi_cell_ready) || (m_ddr_awvalid && m_ddr_awready) ||
      (m_ddr_arvalid && m_ddr_arready) || (m_ddr_rvalid && m_ddr_rready) || m_ddr_bvalid)
    last_progress = longint'(cycle);
end

// progress lines for debugging a run
always @(posedge clk) begin
  if (verbose && cycle % longint'(progress_every) == 0)
    $display(
        "  %0d: room %0d, %0d of %0d copies reserved, %0d reads due, ti_free %b, offer %0d, aw %0d%0d w %0d%0d b %0d%0d ar %0d%0d r %0d%0d",
        cycle,
        tdi_cellin_copy_room,
        reserve_index,
        copy_q.size(),
        read_blk.size(),
        tdi_cellin_ti_free,
        tdi_cellin_offer_valid,
        m_ddr_awvalid,
        m_ddr_awready,
        m_ddr_wvalid,
        m_ddr_wready,
        m_ddr_bvalid,
        m_ddr_bready,
        m_ddr_arvalid,
        m_ddr_arready,
        m_ddr_rvalid,
        m_ddr_rready
    );
end

// pool room flips at random where a test asks for it
always @(posedge clk) begin
  if (room_flip_per_mille > 0) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (int'($urandom % 1000) < room_flip_per_mille) room[s] <= !room[s];
    end
  end
end

// checks an offer against its stream's head FEC block
task automatic check_offer(mgz_tdi_offer_t offer, string what);
  ti_blk  blk;
  fec_exp fec;
  blk = head_of(int'(offer.stream));
  if (blk == null) begin
    error($sformatf("%s of stream %0d r %0d with no TI block taken", what, offer.stream, offer.r));
    return;
  end
  if (blk.next_r >= blk.fec.size()) return;
  fec = blk.fec[blk.next_r];
  if (blk.err != ERR_NONE && offer.n_cells != '0)
    error($sformatf(
          "%s: error frame r %0d of refused TI block %0d with N_cells %0d, expected 0",
          what,
          offer.r,
          blk.index,
          offer.n_cells
          ));
  if (int'(offer.r) != blk.next_r || int'(offer.err) != fec.err ||
      offer.last != (blk.next_r == blk.frames - 1) || offer.frame != blk.take.frame ||
      (fec.err == ERR_NONE && int'(offer.n_cells) != blk.n_cells)) begin
    error($sformatf(
          "%s: stream %0d r %0d err %0s last %0d n_cells %0d, expected TI block %0d r %0d err %0s last %0d n_cells %0d%0s",
          what,
          offer.stream,
          offer.r,
          err_name(
              int'(offer.err)
          ),
          offer.last,
          offer.n_cells,
          blk.index,
          blk.next_r,
          err_name(
              fec.err
          ),
          blk.next_r == blk.frames - 1,
          blk.n_cells,
          offer.frame != blk.take.frame ? ", frame fields differ" : ""
          ));
  end
endtask

// a FEC block leaves by ADMIT or LEAVE
task automatic fec_leaves(int stream, bit admit, int err);
  ti_blk blk;
  blk = head_of(stream);
  if (blk == null) return;
  if (admit) begin
    cell_q.push_back(blk.fec[blk.next_r]);
    cell_stream_q.push_back(stream);
    admitted_count++;
  end else if (err != ERR_NONE) begin
    error_frames[stream][err]++;
  end else begin
    dropped_count++;
  end
  blk.next_r++;
  if (blk.next_r >= blk.frames) begin
    blk.ended = 1'b1;
    blk.end_cycle = cycle;
    void'(stream_q[stream].pop_front());
  end
endtask

// memory-lane side: offers, locks and outcomes, then cells
always @(posedge clk) begin
  if (rst_n && !reset_req) begin
    // cells
    cellin_tdi_cell_ready <= chance(ready_pct);
    if (tdi_cellin_cell_valid && cellin_tdi_cell_ready) begin
      if (cell_q.size() == 0) begin
        error($sformatf("cell %08x with no FEC block admitted", tdi_cellin_cell));
      end else begin
        fec_exp fec;
        fec = cell_q[0];
        if (cell_pos == 0) fec_first_cycle.push_back(cycle);
        if (tdi_cellin_cell !== fec.cells[cell_pos] ||
            tdi_cellin_cell_last !== (cell_pos == fec.cells.size() - 1)) begin
          error($sformatf(
                "stream %0d r %0d cell %0d: %08x last %0d, expected %08x last %0d",
                cell_stream_q[0],
                fec.r,
                cell_pos,
                tdi_cellin_cell,
                tdi_cellin_cell_last,
                fec.cells[cell_pos],
                cell_pos == fec.cells.size() - 1
                ));
        end
        cells_seen++;
        cell_pos++;
        if (cell_pos == fec.cells.size()) begin
          fec_last_cycle.push_back(cycle);
          fec_cells.push_back(fec.cells.size());
          void'(cell_q.pop_front());
          void'(cell_stream_q.pop_front());
          cell_pos = 0;
        end
      end
    end

    // offer stability and withdrawals
    if (tdi_cellin_offer_valid) begin
      if (prev_offer_valid && !offer_change_allowed && tdi_cellin_offer != prev_offer)
        error("offer changed while valid");
      if (!prev_offer_valid || offer_change_allowed) check_offer(tdi_cellin_offer, "offer");
    end else if (prev_offer_valid && !offer_change_allowed) begin
      if (locked) begin
        error("offer fell while locked");
      end else begin
        // the unit may decide a cycle or two ahead of the fall
        if (room_seen[prev_offer.stream] && room_seen_before[prev_offer.stream])
          error($sformatf(
                "offer of stream %0d r %0d withdrawn while the stream had pool room",
                prev_offer.stream,
                prev_offer.r
                ));
        withdrawals[prev_offer.stream]++;
        withdraw_cycle = cycle;
        withdraw_bytes_read = u_lpddr.bytes_read;
      end
    end
    offer_change_allowed = cellin_tdi_offer_done;
    room_seen_before = room_seen;
    room_seen = pool_tdi_stream_room;
    prev_offer_valid = tdi_cellin_offer_valid;
    prev_offer = tdi_cellin_offer;

    // lock, hold, outcome
    cellin_tdi_offer_done <= 1'b0;
    deciding = 1'b0;
    if (cellin_tdi_offer_take) begin
      if (locked) error("offer taken twice");
      locked = 1'b1;
      locked_offer = tdi_cellin_offer;
      lock_timer = rand_range(1, lane_lock_max);
      check_offer(locked_offer, "locked offer");
    end else if (locked) begin
      if (!tdi_cellin_offer_valid || tdi_cellin_offer != locked_offer)
        error("locked offer not held");
      lock_timer--;
      if (lock_timer <= 0) begin
        ti_blk blk;
        mgz_tdi_outcome_e outcome;
        int stream;
        stream = int'(locked_offer.stream);
        blk = head_of(stream);
        if (locked_offer.err != ERR_NONE) begin
          outcome = TDI_LEAVE;
        end else if (!room[stream] || chance(lane_return_pct)) begin
          outcome = TDI_RETURN;
        end else if (blk != null && blk.next_r < blk.fec.size() && !blk.fec[blk.next_r].admit) begin
          outcome = TDI_LEAVE;
        end else begin
          outcome = TDI_ADMIT;
        end
        cellin_tdi_offer_done <= 1'b1;
        cellin_tdi_offer_outcome <= outcome;
        deciding = 1'b1;
        if (verbose)
          $display(
              "  %0d: stream %0d r %0d err %0s %0s",
              cycle,
              stream,
              locked_offer.r,
              err_name(
                  int'(locked_offer.err)
              ),
              outcome.name()
          );
        locked = 1'b0;
        if (outcome == TDI_RETURN) returned_count++;
        else fec_leaves(stream, outcome == TDI_ADMIT, int'(locked_offer.err));
      end
    end
    lane_want <= 1'b0;
    if (!locked && !deciding && !cellin_tdi_offer_take && tdi_cellin_offer_valid && !offer_change_allowed &&
        cell_q.size() == 0 && !lane_hold[tdi_cellin_offer.stream]) begin
      if (tdi_cellin_offer.err != ERR_NONE || room[tdi_cellin_offer.stream])
        lane_want <= chance(lane_take_pct);
      else lane_want <= chance(lane_unroomed_take_pct);
    end
  end else begin
    lane_want <= 1'b0;
    cellin_tdi_offer_done <= 1'b0;
    cellin_tdi_cell_ready <= 1'b0;
  end
end

// register-side events
always @(posedge clk) begin
  if (rst_n && !reset_req) begin
    if (tdi_regs_bank_take.valid) begin
      if (bank_take_exp.size() == 0) begin
        error("bank take with no take");
      end else begin
        ti_blk blk;
        blk = bank_take_exp.pop_front();
        if (tdi_regs_bank_take.code_slot != blk.take.frame.code_slot ||
            tdi_regs_bank_take.code_bank != blk.take.frame.code_bank ||
            tdi_regs_bank_take.table_set != blk.take.frame.table_set ||
            tdi_regs_bank_take.table_bank != blk.take.frame.table_bank)
          error($sformatf(
                "bank take %p, expected TI block %0d's banks", tdi_regs_bank_take, blk.index));
      end
    end
    if (tdi_regs_bank_release.valid) begin
      bit found;
      found = 1'b0;
      foreach (taken[i]) begin
        if (!found && taken[i].ended && !taken[i].released &&
            tdi_regs_bank_release.code_slot == taken[i].take.frame.code_slot &&
            tdi_regs_bank_release.code_bank == taken[i].take.frame.code_bank &&
            tdi_regs_bank_release.table_set == taken[i].take.frame.table_set &&
            tdi_regs_bank_release.table_bank == taken[i].take.frame.table_bank) begin
          taken[i].released = 1'b1;
          found = 1'b1;
        end
      end
      if (!found)
        error($sformatf("bank release %p matches no ended TI block", tdi_regs_bank_release));
    end
    if (tdi_regs_evt.block_valid) evt_blocks[tdi_regs_evt.block_stream]++;
    if (tdi_regs_evt.err_valid) evt_errors[tdi_regs_evt.err_stream][int'(tdi_regs_evt.err)]++;
  end
end

// cycles of the take answer, bank events, block event and entry release
longint bank_take_due[$];
int refusals_answered[STREAMS];
int entries_held[STREAMS];
bit [STREAMS-1:0] free_due;
int take_stream;
int held_both_checks;
longint release_due[$];
longint block_due[$];
int block_due_stream[$];

always @(posedge clk) begin
  if (!rst_n || reset_req) begin
    bank_take_due.delete();
    release_due.delete();
    block_due.delete();
    block_due_stream.delete();
    free_due = '0;
    for (int s = 0; s < STREAMS; s++) begin
      refusals_answered[s] = 0;
      entries_held[s] = 0;
    end
  end else begin
    // bank take
    if (bank_take_due.size() > 0 && bank_take_due[0] == longint'(cycle)) begin
      if (!tdi_regs_bank_take.valid) error("no bank take in the cycle after the take answer");
      void'(bank_take_due.pop_front());
    end else if (tdi_regs_bank_take.valid) begin
      error("bank take in a cycle other than the one after a take answer");
    end

    // refusal error events
    if (tdi_regs_evt.err_valid && (tdi_regs_evt.err == ERR_CODE_INVALID ||
                                   tdi_regs_evt.err == ERR_TABLE ||
                                   tdi_regs_evt.err == ERR_CELL_COUNT)) begin
      if (refusals_answered[tdi_regs_evt.err_stream] == 0)
        error($sformatf(
              "%0s error event of stream %0d before its take answer",
              err_name(
                  int'(tdi_regs_evt.err)
              ),
              tdi_regs_evt.err_stream
              ));
      else refusals_answered[tdi_regs_evt.err_stream]--;
    end

    // entries freed in the cycle before
    for (int s = 0; s < STREAMS; s++) begin
      if (free_due[s] && !tdi_cellin_ti_free[s])
        error($sformatf("stream %0d: no free entry in the cycle after its TI block left", s));
    end
    free_due = '0;

    // a TI block leaves with its last FEC block
    if (cellin_tdi_offer_done && cellin_tdi_offer_outcome != TDI_RETURN &&
        tdi_cellin_offer_valid && tdi_cellin_offer.last) begin
      int stream;
      stream = int'(tdi_cellin_offer.stream);
      release_due.push_back(longint'(cycle) + 1);
      block_due.push_back(longint'(cycle) + 1);
      block_due_stream.push_back(stream);
      if (entries_held[stream] == TDI_ENTRIES) begin
        held_both_checks++;
        if (tdi_cellin_ti_free[stream])
          error($sformatf("stream %0d: entry free in the cycle its TI block left", stream));
      end
      if (entries_held[stream] > 0) entries_held[stream]--;
      free_due[stream] = 1'b1;
    end

    // release and block event, in order and due in the cycle after the leave
    if (tdi_regs_bank_release.valid) begin
      if (release_due.size() == 0) begin
        error("bank release with no TI block left");
      end else begin
        if (release_exact && release_due[0] != longint'(cycle))
          error($sformatf(
                "bank release %0d cycles after its TI block left, expected 1",
                longint'(cycle) - release_due[0] + 1
                ));
        void'(release_due.pop_front());
      end
    end
    if (tdi_regs_evt.block_valid) begin
      if (block_due.size() == 0 || block_due_stream[0] != int'(tdi_regs_evt.block_stream)) begin
        error($sformatf(
              "block event of stream %0d with no TI block of it left", tdi_regs_evt.block_stream));
      end else begin
        if (release_exact && block_due[0] != longint'(cycle))
          error($sformatf(
                "block event %0d cycles after its TI block left, expected 1",
                longint'(cycle) - block_due[0] + 1
                ));
        void'(block_due.pop_front());
        void'(block_due_stream.pop_front());
      end
    end
    if (release_exact && release_due.size() > 0 && release_due[0] == longint'(cycle))
      error("no bank release in the cycle after a TI block left");
    if (release_exact && block_due.size() > 0 && block_due[0] == longint'(cycle))
      error("no block event in the cycle after a TI block left");

    // take answer; a take in this cycle counts from the next
    if (cellin_tdi_take_valid) take_stream = int'(cellin_tdi_take.stream);
    if (tdi_cellin_take_done) begin
      bank_take_due.push_back(longint'(cycle) + 1);
      entries_held[take_stream]++;
      if (!tdi_cellin_take_copy) refusals_answered[take_stream]++;
    end
  end
end

// every LPDDR burst on ID 0 and inside the TI buffer of a TI block taken
// for copy that has not ended; its bytes count for that TI block
function automatic ti_blk owner_of(longint address);
  foreach (taken[i]) begin
    if (taken[i].err == ERR_NONE && !taken[i].ended && address >= taken[i].base_bytes &&
        address < taken[i].base_bytes + taken[i].written)
      return taken[i];
  end
  return null;
endfunction

always @(posedge clk) begin
  if (rst_n && !reset_req) begin
    if (m_ddr_awvalid && m_ddr_awready) begin
      ti_blk blk;
      blk = owner_of(longint'(m_ddr_awaddr));
      if (m_ddr_awid != '0) error($sformatf("write burst on ID %0d", m_ddr_awid));
      if (blk == null)
        error($sformatf("write burst at 0x%0h outside every TI buffer in use", m_ddr_awaddr));
      else blk.bytes_written += TDI_BURST_BYTES;
    end
    if (m_ddr_arvalid && m_ddr_arready) begin
      ti_blk blk;
      blk = owner_of(longint'(m_ddr_araddr));
      if (m_ddr_arid != '0) error($sformatf("read burst on ID %0d", m_ddr_arid));
      if (blk == null)
        error($sformatf("read burst at 0x%0h outside every TI buffer in use", m_ddr_araddr));
      else blk.bytes_read += TDI_BURST_BYTES;
    end
  end
end

// test frame
longint violations_at_start;
longint test_start;

// bench controls change between clock edges, away from the design's sampling
task automatic reset_unit(int cycles = 4);
  @(negedge clk);
  reset_req = 1'b1;
  repeat (cycles) @(negedge clk);
  reset_req = 1'b0;
  @(negedge clk);
endtask

task automatic default_knobs();
  take_gap_max = 4;
  reserve_pct = 70;
  read_latency_min = 20;
  read_latency_max = 140;
  copy_gap_pct = 10;
  lane_take_pct = 60;
  lane_lock_max = 4;
  lane_return_pct = 5;
  lane_unroomed_take_pct = 0;
  lane_hold = '0;
  ready_pct = 80;
  room_flip_per_mille = 0;
  room = '1;
  take_at_release = 1'b0;
  u_lpddr.set_stalls(10, 10, 10, 10, 10);
  u_lpddr.set_latency(20, 40);
  u_lpddr.set_refresh(0, 0);
  u_lpddr.hold_aw = 1'b0;
  u_lpddr.hold_w  = 1'b0;
  u_lpddr.hold_ar = 1'b0;
  u_lpddr.hold_r  = 1'b0;
  u_lpddr.hold_b  = 1'b0;
  release_exact   = 1'b0;
endtask

task automatic begin_test(string name, string case_name);
  current_test = name;
  test_start   = longint'(cycle);
  test_errors  = 0;
  default_knobs();
  take_q.delete();
  reset_unit();
  u_lpddr.clear_counters();
  violations_at_start = longint'(u_lpddr.violations);
  fec_first_cycle.delete();
  fec_last_cycle.delete();
  fec_cells.delete();
  cells_seen = 0;
  admitted_count = 0;
  dropped_count = 0;
  returned_count = 0;
  release_take_misses = 0;
  load_case(case_name);
endtask

function automatic bit all_done();
  if (take_q.size() > 0 || take_wait != null || locked || cell_q.size() > 0) return 1'b0;
  if (read_blk.size() > 0 || reserve_index < copy_q.size()) return 1'b0;
  foreach (taken[i]) if (!taken[i].ended) return 1'b0;
  return 1'b1;
endfunction

// waits until every TI block queued has ended, or the limit
task automatic wait_done(longint limit);
  longint start;
  start = longint'(cycle);
  last_progress = start;
  while (!all_done() && longint'(cycle) - start < limit &&
         longint'(cycle) - last_progress < STALL_CYCLES)
    @(negedge clk);
  if (!all_done() && longint'(cycle) - last_progress >= STALL_CYCLES)
    error($sformatf("no progress for %0d cycles", STALL_CYCLES));
  if (!all_done()) begin
    int pending;
    pending = 0;
    foreach (taken[i]) if (!taken[i].ended) pending++;
    error($sformatf(
          "not finished after %0d cycles: %0d takes queued, %0d TI blocks taken and not ended, %0d FEC blocks admitted and not read out, %0d reads due",
          longint'(cycle) - start,
          take_q.size(),
          pending,
          cell_q.size(),
          read_blk.size()
          ));
    foreach (taken[i]) begin
      if (!taken[i].ended && i < 4)
        $display(
            "    TI block %0d stream %0d: %0d of %0d FEC blocks left, copied %0d",
            taken[i].index,
            taken[i].stream,
            taken[i].next_r,
            taken[i].frames,
            taken[i].copied
        );
    end
  end
  // trailing events
  repeat (200) @(negedge clk);
endtask

task automatic queue_blocks(int first = 0, int last = -1);
  if (last < 0) last = blocks.size() - 1;
  for (int i = first; i <= last; i++) take_q.push_back(blocks[i]);
endtask

// events, counters, banks and LPDDR traffic against the TI blocks taken
task automatic end_checks(bit check_bytes);
  int want_blocks[STREAMS];
  int want_errors[STREAMS][ERR_CODES];
  int want_frames[STREAMS][ERR_CODES];
  longint want_written;
  longint want_read;
  want_written = 0;
  want_read = 0;
  for (int s = 0; s < STREAMS; s++) begin
    want_blocks[s] = 0;
    for (int e = 0; e < ERR_CODES; e++) begin
      want_errors[s][e] = 0;
      want_frames[s][e] = 0;
    end
  end
  foreach (taken[i]) begin
    ti_blk blk;
    blk = taken[i];
    want_blocks[blk.stream]++;
    if (blk.err != ERR_NONE) want_errors[blk.stream][blk.err]++;
    else if (blk.inject == INJECT_COPY_ERROR || blk.inject == INJECT_SHORT_COPY)
      want_errors[blk.stream][ERR_CELL_READ]++;
    else if (blk.inject == INJECT_WRITE_ERROR) want_errors[blk.stream][ERR_DDR_WRITE]++;
    foreach (blk.fec[r]) begin
      if (blk.fec[r].err == ERR_DDR_READ) want_errors[blk.stream][ERR_DDR_READ]++;
      if (blk.fec[r].err != ERR_NONE) want_frames[blk.stream][blk.fec[r].err]++;
    end
    if (blk.inject == INJECT_SHORT_COPY) begin
      // a short copy writes at most the bands it completed and is never read
      want_written += blk.bytes_written;
      if (blk.bytes_written > blk.written_max || blk.bytes_read != 0)
        error($sformatf(
              "TI block %0d copied short: %0d bytes in write bursts and %0d in read bursts, expected at most %0d and none",
              blk.index,
              blk.bytes_written,
              blk.bytes_read,
              blk.written_max
              ));
    end else if (blk.err == ERR_NONE) begin
      want_written += blk.written;
      want_read += blk.read;
      if (check_bytes && (blk.bytes_written != blk.written || blk.bytes_read != blk.read))
        error($sformatf(
              "TI block %0d (B %0d): %0d bytes in write bursts and %0d in read bursts, expected %0d and %0d",
              blk.index,
              blk.tile,
              blk.bytes_written,
              blk.bytes_read,
              blk.written,
              blk.read
              ));
    end
    if (!blk.released && blk.ended) error($sformatf("TI block %0d: no bank release", blk.index));
  end
  if (bank_take_exp.size() > 0)
    error($sformatf("%0d takes without a bank take", bank_take_exp.size()));
  for (int s = 0; s < STREAMS; s++) begin
    if (evt_blocks[s] != want_blocks[s])
      error($sformatf("stream %0d: %0d block events, expected %0d", s, evt_blocks[s], want_blocks[s]
            ));
    for (int e = 1; e < ERR_CODES; e++) begin
      if (evt_errors[s][e] != want_errors[s][e])
        error($sformatf(
              "stream %0d: %0d %0s error events, expected %0d",
              s,
              evt_errors[s][e],
              err_name(
                  e
              ),
              want_errors[s][e]
              ));
      if (error_frames[s][e] != want_frames[s][e])
        error($sformatf(
              "stream %0d: %0d %0s error frames, expected %0d",
              s,
              error_frames[s][e],
              err_name(
                  e
              ),
              want_frames[s][e]
              ));
    end
  end
  if (longint'(u_lpddr.violations) != violations_at_start)
    error($sformatf(
          "%0d LPDDR burst check violations", longint'(u_lpddr.violations) - violations_at_start));
  if (check_bytes) begin
    if (u_lpddr.bytes_written != want_written || u_lpddr.bytes_read != want_read)
      error($sformatf(
            "LPDDR bytes written %0d read %0d, expected %0d and %0d",
            u_lpddr.bytes_written,
            u_lpddr.bytes_read,
            want_written,
            want_read
            ));
  end
  if (tdi_cellin_offer_valid) error("offer still valid at the end");
  if (tdi_cellin_cell_valid) error("cell still valid at the end");
endtask

task automatic end_test();
  $display("  %0d cycles", longint'(cycle) - test_start);
  if (test_errors == 0) begin
    passed++;
    $display("PASS %s", current_test);
  end else begin
    failed++;
    $display("FAIL %s: %0d errors", current_test, test_errors);
  end
endtask

// queue the whole case, wait for it and check it
task automatic run_case(longint limit, bit check_bytes);
  queue_blocks();
  wait_done(limit);
  end_checks(check_bytes);
endtask

function automatic longint case_cells();
  longint total;
  total = 0;
  foreach (blocks[i]) total += blocks[i].cells.size() + blocks[i].frames * 64;
  return total;
endfunction
