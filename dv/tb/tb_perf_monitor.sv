// the monitor reads a few fields of the structs it is given
/* verilator lint_off UNUSEDSIGNAL */
module tb_perf_monitor
  import mgz_pkg::*;
#(
    parameter int unsigned STREAMS = 8
) (
    input logic clk,
    input logic rst_n,

    // decoder
    input logic                            pool_seq_valid,
    input logic                            seq_pool_ready,
    input mgz_slot_frame_t                 pool_seq_frame,
    input logic                            issue_valid,
    input mgz_issue_t                      issue,
    input logic                            squash,
    input logic                            hd_write,
    input logic            [SUBSLOT_W-1:0] hd_subslot,
    input logic                            hazard_stall,
    input logic                            starved,
    input logic                            full_stall,

    // cell path
    input logic           cell_valid,
    input mgz_cell_beat_t cell_beat,
    input logic           cell_ready,
    input logic           llr_valid,
    input mgz_llr_beat_t  llr_beat,
    input logic           llr_ready,
    input logic           chunk_valid,
    input mgz_chunk_t     chunk,
    input logic           chunk_ready,

    // slot requests of the cell input
    input logic                         alloc_valid,
    input mgz_alloc_req_t               alloc_req,
    input logic                         alloc_ready,
    input logic                         alloc_rsp_valid,
    input mgz_alloc_rsp_t               alloc_rsp,
    input logic           [STREAMS-1:0] stream_room
);

  localparam int unsigned SUBSLOTS = 1 << SUBSLOT_W;

  typedef struct {
    int unsigned stream;
    int unsigned index;
    int unsigned code_slot;
    int unsigned circulants;
    int unsigned subslot;
    longint first_log;
    longint first_issue;
    longint last_issue;
    longint last_commit;
    longint issues;
    longint committed;
  } decoded_t;

  typedef struct {
    int frame;
    longint cycle;
  } issue_entry_t;

  // one frame of one lane as seen at the demapper input
  typedef struct {
    int unsigned cells;
    longint first_cell;
    longint last_cell;
    longint stalls;
    longint longest_stall;
    longint longest_stall_end;
    longint gap;
    longint gap_other_lane;
    longint gap_idle;
    longint gap_stalls;
    bit aborted;
  } lane_frame_t;

  longint cycle = 0;

  // decoder counts
  decoded_t decoded[$];
  int subslot_frame[SUBSLOTS];
  issue_entry_t issue_log[$];
  int last_issued_frame = -1;
  int unsigned interleaved = 0;
  int unsigned unknown_writes = 0;
  longint first_commit = -1;
  longint last_commit = -1;
  longint committed_total = 0;
  longint issues_total = 0;
  longint squashes = 0;

  // cycle-by-cycle record of the decoder, kept so that a window can be
  // classified once its end is known
  localparam byte unsigned ACT_ISSUE = 1;
  localparam byte unsigned ACT_HAZARD = 2;
  localparam byte unsigned ACT_IDLE = 3;
  localparam byte unsigned ACT_STARVED = 4;
  localparam byte unsigned ACT_FULL = 5;
  byte unsigned activity[$];

  // cell path counts
  lane_frame_t lane_frames[2][$];
  bit in_frame[2];
  bit llr_in_frame[2];
  lane_frame_t current[2];
  longint llr_frame_stalls[2][$];
  longint llr_frame_longest[2][$];
  longint llr_frame_longest_end[2][$];
  // stream and index of each frame granted a slot, per lane in grant order,
  // which is the order in which the frames reach the demapper
  int unsigned lane_frame_ids[2][$];
  int unsigned lane_frame_subslots[2][$];
  int unsigned alloc_ids[$];
  longint cell_run[2];
  longint llr_run[2];
  longint llr_longest[2];
  longint llr_longest_end[2];
  longint gap_other_lane[2];
  longint gap_idle[2];
  longint gap_stalls[2];
  mgz_lane_e alloc_lanes[$];
  longint memory_grants[$];
  longint memory_requests[$];
  longint request_start = -1;
  int unsigned alloc_unpaired = 0;

  // the last cycle each stream was at its slot quota, and the cycle its room
  // returned after that; taken for each memory frame when it asks for a slot
  longint room_lost[STREAMS];
  longint room_back[STREAMS];
  longint request_room_lost = -1;
  longint request_room_back = -1;
  longint memory_room_lost[$];
  longint memory_room_back[$];

  longint llr_current[2];
  longint last_cell_end[2];
  longint cell_stalls_outside = 0;
  longint llr_stalls_outside = 0;
  longint llr_header_holds = 0;
  longint cell_header_holds = 0;
  longint chunk_stalls = 0;
  int unsigned chunk_ends = 0;

  function automatic void clear();
    cycle = 0;
    decoded.delete();
    issue_log.delete();
    activity.delete();
    last_issued_frame = -1;
    interleaved = 0;
    unknown_writes = 0;
    for (int unsigned s = 0; s < SUBSLOTS; s++) subslot_frame[s] = -1;
    first_commit = -1;
    last_commit = -1;
    committed_total = 0;
    issues_total = 0;
    squashes = 0;
    for (int lane = 0; lane < 2; lane++) begin
      lane_frames[lane].delete();
      llr_frame_stalls[lane].delete();
      llr_frame_longest[lane].delete();
      llr_frame_longest_end[lane].delete();
      lane_frame_ids[lane].delete();
      lane_frame_subslots[lane].delete();
      cell_run[lane] = 0;
      llr_run[lane] = 0;
      llr_longest[lane] = 0;
      llr_longest_end[lane] = -1;
      gap_other_lane[lane] = 0;
      gap_idle[lane] = 0;
      gap_stalls[lane] = 0;
      in_frame[lane] = 1'b0;
      llr_in_frame[lane] = 1'b0;
      last_cell_end[lane] = -1;
    end
    cell_stalls_outside = 0;
    llr_stalls_outside = 0;
    llr_header_holds = 0;
    cell_header_holds = 0;
    chunk_stalls = 0;
    chunk_ends = 0;
    alloc_lanes.delete();
    alloc_ids.delete();
    memory_grants.delete();
    memory_requests.delete();
    request_start  = -1;
    alloc_unpaired = 0;
    for (int unsigned s = 0; s < STREAMS; s++) begin
      room_lost[s] = -1;
      room_back[s] = -1;
    end
    request_room_lost = -1;
    request_room_back = -1;
    memory_room_lost.delete();
    memory_room_back.delete();
  endfunction

  initial clear();

  // decoder; a circulant (a quarter in the small build) counts as
  // committed when its hard decisions are written, which a squashed one
  // never is
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      if (pool_seq_valid && seq_pool_ready) begin
        decoded_t entry;
        entry.stream = int'(pool_seq_frame.frame.stream);
        entry.index = int'(pool_seq_frame.frame.index);
        entry.code_slot = int'(pool_seq_frame.frame.code_slot);
        entry.circulants = int'(pool_seq_frame.frame.code.desc_count);
        entry.subslot = int'(pool_seq_frame.subslot);
        entry.first_log = -1;
        entry.first_issue = -1;
        entry.last_issue = -1;
        entry.last_commit = -1;
        entry.issues = 0;
        entry.committed = 0;
        subslot_frame[int'(pool_seq_frame.subslot)] = decoded.size();
        decoded.push_back(entry);
      end

      if (hd_write) begin
        automatic int frame = subslot_frame[int'(hd_subslot)];
        if (frame < 0) unknown_writes++;
        else decoded[frame].committed++;
      end

      if (squash) squashes++;

      if (issue_valid) begin
        automatic int frame = subslot_frame[int'(issue.subslot)];
        issue_log.push_back('{frame, cycle});
        issues_total++;
        if (frame >= 0) begin
          if (decoded[frame].first_issue < 0) begin
            decoded[frame].first_issue = cycle;
            decoded[frame].first_log   = longint'(issue_log.size()) - 1;
          end else if (frame != last_issued_frame) begin
            interleaved++;
          end
          decoded[frame].issues++;
          decoded[frame].last_issue = cycle;
        end
        last_issued_frame = frame;
        activity.push_back(ACT_ISSUE);
      end else if (hazard_stall) begin
        activity.push_back(ACT_HAZARD);
      end else if (starved) begin
        activity.push_back(ACT_STARVED);
      end else if (full_stall) begin
        activity.push_back(ACT_FULL);
      end else begin
        activity.push_back(ACT_IDLE);
      end
    end
  end

  // the committed circulants of a frame are its first ones, since a squash
  // takes the last iteration issued; gives each frame's window end and the
  // whole run's window
  function automatic void finish();
    first_commit = -1;
    last_commit = -1;
    committed_total = 0;
    foreach (decoded[n]) begin
      decoded[n].last_commit = -1;
      if (decoded[n].committed == 0 || decoded[n].committed > decoded[n].issues) continue;
      decoded[n].last_commit = issue_log[decoded[n].first_log+decoded[n].committed-1].cycle;
      committed_total += decoded[n].committed;
      if (first_commit < 0 || decoded[n].first_issue < first_commit) begin
        first_commit = decoded[n].first_issue;
      end
      if (decoded[n].last_commit > last_commit) last_commit = decoded[n].last_commit;
    end
  endfunction

  function automatic longint window_count(longint first, longint last, byte unsigned kind);
    longint count = 0;
    for (longint c = first; c <= last; c++) if (activity[c-1] == kind) count++;
    return count;
  endfunction

  function automatic longint issues_in(longint first, longint last);
    return window_count(first, last, ACT_ISSUE);
  endfunction

  function automatic longint hazards_in(longint first, longint last);
    return window_count(first, last, ACT_HAZARD);
  endfunction

  function automatic longint starved_in(longint first, longint last);
    return window_count(first, last, ACT_STARVED);
  endfunction

  function automatic longint full_in(longint first, longint last);
    return window_count(first, last, ACT_FULL);
  endfunction

  // runs of consecutive refused cycles within a frame
  function automatic void note_cell_refusal(int lane);
    cell_run[lane]++;
    if (cell_run[lane] > current[lane].longest_stall) begin
      current[lane].longest_stall = cell_run[lane];
      current[lane].longest_stall_end = cycle;
    end
  endfunction

  function automatic void note_llr_refusal(int lane);
    llr_current[lane]++;
    llr_run[lane]++;
    if (llr_run[lane] > llr_longest[lane]) begin
      llr_longest[lane] = llr_run[lane];
      llr_longest_end[lane] = cycle;
    end
  endfunction

  function automatic void start_llr_frame(int lane);
    llr_in_frame[lane] = 1'b1;
    llr_current[lane] = 0;
    llr_run[lane] = 0;
    llr_longest[lane] = 0;
    llr_longest_end[lane] = -1;
  endfunction

  function automatic void end_llr_frame(int lane);
    llr_in_frame[lane] = 1'b0;
    llr_frame_stalls[lane].push_back(llr_current[lane]);
    llr_frame_longest[lane].push_back(llr_longest[lane]);
    llr_frame_longest_end[lane].push_back(llr_longest_end[lane]);
  endfunction

  // cell path
  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit any_frame = in_frame[0] || in_frame[1];
      automatic bit any_llr_frame = llr_in_frame[0] || llr_in_frame[1];
      automatic int cell_refused_lane = -1;
      automatic int llr_refused_lane = -1;

      // a refused beat counts against the frame of its own lane
      if (cell_valid && !cell_ready) begin
        automatic int lane = cell_beat.lane == LANE_SAT ? 1 : 0;
        if (in_frame[lane]) begin
          current[lane].stalls++;
          note_cell_refusal(lane);
          cell_refused_lane = lane;
        end else if (any_frame) begin
          cell_header_holds++;
        end else begin
          cell_stalls_outside++;
        end
      end
      if (llr_valid && !llr_ready) begin
        if (!any_llr_frame) llr_stalls_outside++;
        if (llr_beat.kind == LBEAT_LLRS) begin
          automatic int lane = llr_beat.lane == LANE_SAT ? 1 : 0;
          if (!llr_in_frame[lane]) start_llr_frame(lane);
          note_llr_refusal(lane);
          llr_refused_lane = lane;
        end else if (any_llr_frame) begin
          llr_header_holds++;
        end
      end
      if (chunk_valid && !chunk_ready) chunk_stalls++;

      // what the demapper input did while a lane was between frames
      for (int lane = 0; lane < 2; lane++) begin
        if (in_frame[lane] || last_cell_end[lane] < 0) continue;
        if (!cell_valid) gap_idle[lane]++;
        else if (!cell_ready) gap_stalls[lane]++;
        else if ((cell_beat.lane == LANE_SAT) != (lane == 1)) gap_other_lane[lane]++;
      end

      // slot quota of each stream
      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (!stream_room[s]) begin
          room_lost[s] = cycle;
          room_back[s] = -1;
        end else if (room_lost[s] >= 0 && room_back[s] < 0) begin
          room_back[s] = cycle;
        end
      end

      // memory-lane grants, paired with their requests in order, and the
      // cycle each granted frame was first asked for
      if (alloc_valid && alloc_req.frame.lane == LANE_MEM && request_start < 0) begin
        automatic int unsigned stream = int'(alloc_req.frame.stream);
        request_start = cycle;
        request_room_lost = stream < STREAMS ? room_lost[stream] : -1;
        request_room_back = stream < STREAMS ? room_back[stream] : -1;
      end
      if (alloc_valid && alloc_ready) begin
        alloc_lanes.push_back(alloc_req.frame.lane);
        alloc_ids.push_back((int'(alloc_req.frame.stream) << 16) | int'(alloc_req.frame.index));
      end
      if (alloc_rsp_valid) begin
        if (alloc_lanes.size() == 0) begin
          alloc_unpaired++;
        end else begin
          automatic mgz_lane_e   lane = alloc_lanes.pop_front();
          automatic int unsigned id = alloc_ids.pop_front();
          if (alloc_rsp.granted) begin
            lane_frame_ids[lane==LANE_SAT?1 : 0].push_back(id);
            lane_frame_subslots[lane==LANE_SAT?1 : 0].push_back(int'(alloc_rsp.subslot));
          end
          if (lane == LANE_MEM && alloc_rsp.granted) begin
            memory_grants.push_back(cycle);
            memory_requests.push_back(request_start);
            memory_room_lost.push_back(request_room_lost);
            memory_room_back.push_back(request_room_back);
            request_start = -1;
          end
        end
      end
      if (chunk_valid && chunk_ready && chunk.kind != CHUNK_DATA) chunk_ends++;

      // a frame starts with its first cell offered, taken or not
      if (cell_valid && cell_beat.kind == BEAT_CELL) begin
        automatic int lane = cell_beat.lane == LANE_SAT ? 1 : 0;
        if (!in_frame[lane]) begin
          in_frame[lane] = 1'b1;
          current[lane].cells = 0;
          current[lane].first_cell = cycle;
          current[lane].stalls = cell_ready ? 0 : 1;
          current[lane].longest_stall = 0;
          current[lane].longest_stall_end = -1;
          cell_run[lane] = 0;
          if (!cell_ready) begin
            note_cell_refusal(lane);
            cell_refused_lane = lane;
          end
          current[lane].aborted = 1'b0;
          current[lane].gap = last_cell_end[lane] < 0 ? -1 : cycle - last_cell_end[lane] - 1;
          current[lane].gap_other_lane = gap_other_lane[lane];
          current[lane].gap_idle = gap_idle[lane];
          current[lane].gap_stalls = gap_stalls[lane];
        end
      end

      if (cell_valid && cell_ready) begin
        automatic int lane = cell_beat.lane == LANE_SAT ? 1 : 0;
        if (cell_beat.kind == BEAT_CELL) begin
          current[lane].cells++;
          current[lane].last_cell = cycle;
          if (cell_beat.last) begin
            in_frame[lane] = 1'b0;
            last_cell_end[lane] = cycle;
            gap_other_lane[lane] = 0;
            gap_idle[lane] = 0;
            gap_stalls[lane] = 0;
            lane_frames[lane].push_back(current[lane]);
          end
        end else if (cell_beat.kind == BEAT_ABORT && in_frame[lane]) begin
          in_frame[lane] = 1'b0;
          current[lane].aborted = 1'b1;
          last_cell_end[lane] = -1;
          lane_frames[lane].push_back(current[lane]);
        end
      end

      if (llr_valid && llr_ready) begin
        automatic int lane = llr_beat.lane == LANE_SAT ? 1 : 0;
        if (llr_beat.kind == LBEAT_LLRS && !llr_in_frame[lane]) start_llr_frame(lane);
        if ((llr_beat.kind == LBEAT_LLRS && llr_beat.last) ||
            (llr_beat.kind == LBEAT_ABORT && llr_in_frame[lane])) begin
          end_llr_frame(lane);
        end
      end

      // a run ends with the first cycle in which its lane is not refused
      for (int lane = 0; lane < 2; lane++) begin
        if (cell_refused_lane != lane) cell_run[lane] = 0;
        if (llr_refused_lane != lane) llr_run[lane] = 0;
      end
    end
  end

endmodule

bind mgz_top tb_perf_monitor #(
    .STREAMS(STREAMS)
) u_perf_monitor (
    .clk            (clk),
    .rst_n          (u_seq.rst_n),
    .pool_seq_valid (u_seq.pool_seq_valid),
    .seq_pool_ready (u_seq.seq_pool_ready),
    .pool_seq_frame (u_seq.pool_seq_frame),
    .issue_valid    (u_seq.seq_ldpc_issue_valid),
    .issue          (u_seq.seq_ldpc_issue),
    .squash         (u_seq.seq_ldpc_squash),
    .hd_write       (u_ldpc.ldpc_pool_hd_valid),
    .hd_subslot     (u_ldpc.ldpc_pool_hd_subslot),
    .hazard_stall   (u_seq.u_seq_chk.mon_hazard_stall),
    .starved        (u_seq.u_seq_chk.mon_starved),
    .full_stall     (u_seq.u_seq_chk.mon_full_stall),
    .cell_valid     (u_demap.cellin_demap_valid),
    .cell_beat      (u_demap.cellin_demap_beat),
    .cell_ready     (u_demap.demap_cellin_ready),
    .llr_valid      (u_bitdi.demap_bitdi_valid),
    .llr_beat       (u_bitdi.demap_bitdi_beat),
    .llr_ready      (u_bitdi.bitdi_demap_ready),
    .chunk_valid    (u_bitdi.bitdi_pool_valid),
    .chunk          (u_bitdi.bitdi_pool_chunk),
    .chunk_ready    (u_bitdi.pool_bitdi_ready),
    .alloc_valid    (u_cellin.cellin_pool_alloc_valid),
    .alloc_req      (u_cellin.cellin_pool_alloc_req),
    .alloc_ready    (u_cellin.pool_cellin_alloc_ready),
    .alloc_rsp_valid(u_cellin.pool_cellin_alloc_rsp_valid),
    .alloc_rsp      (u_cellin.pool_cellin_alloc_rsp),
    .stream_room    (u_cellin.pool_cellin_stream_room)
);
