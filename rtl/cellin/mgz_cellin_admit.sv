module mgz_cellin_admit
  import mgz_pkg::*;
  import mgz_cellin_pkg::*;
#(
    parameter int unsigned STREAMS = 8
) (
    input logic clk,
    input logic rst_n,

    // only some fields of the configuration and table word are read here
    // verilator lint_off UNUSEDSIGNAL
    input mgz_global_cfg_t               regs_all_global_cfg,
    input mgz_stream_cfg_t [STREAMS-1:0] regs_all_stream_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // requests from the two lanes, held until answered
    input  logic                sat_admit_req,
    input  mgz_cellin_sat_req_t sat_admit_req_data,
    output logic                admit_sat_done,
    input  logic                mem_admit_req,
    input  mgz_cellin_mem_req_t mem_admit_req_data,
    output logic                admit_mem_done,
    output mgz_cellin_grant_t   admit_lane_grant,

    // lookups in the register block
    output logic              [      CODE_W-1:0] admit_regs_code_slot,
    input  mgz_code_hdr_t                        regs_admit_code_hdr,
    input  logic                                 regs_admit_code_bank,
    output logic              [      TSET_W-1:0] admit_regs_table_set,
    input  logic                                 regs_admit_table_bank,
    output logic              [    MODCOD_W-1:0] admit_regs_modcod,
    input  mgz_modcod_entry_t                    regs_admit_modcod_entry,
    output logic                                 admit_regs_tbl_rd_req,
    output logic              [TSET_W+TWORD_W:0] admit_regs_tbl_rd_addr,
    // only BITS of the table word is read
    // verilator lint_off UNUSEDSIGNAL
    input  logic              [            31:0] regs_admit_tbl_rd_data,
    // verilator lint_on UNUSEDSIGNAL
    output mgz_bank_use_t                        admit_regs_bank_admit,

    // slot request
    output logic           admit_pool_alloc_valid,
    output mgz_alloc_req_t admit_pool_alloc_req,
    input  logic           pool_admit_alloc_ready,
    input  logic           pool_admit_alloc_rsp_valid,
    input  mgz_alloc_rsp_t pool_admit_alloc_rsp,

    output mgz_stat_evt_t                            admit_regs_evt,
    output logic                                     admit_regs_sat_drop,
    output logic                                     admit_regs_sat_protocol,
    output logic          [STREAMS-1:0][INDEX_W-1:0] admit_regs_next_index,
    output logic                                     admit_idle
);

  typedef enum logic [3:0] {
    ADMIT_IDLE,
    ADMIT_MAP,
    ADMIT_LOOKUP,
    ADMIT_WAIT,
    ADMIT_BITS,
    ADMIT_CHECK,
    ADMIT_ALLOC,
    ADMIT_RESPONSE,
    ADMIT_DROP,
    ADMIT_ANSWER
  } admit_state_e;

  typedef struct packed {
    logic valid;
    logic [CELL_COUNT_W-1:0] cells;
  } cell_count_t;

  // frame length in cells for the bits per cell, valid only where b divides N
  function automatic cell_count_t cells_per_frame(logic is_short, logic [BPC_W-1:0] bits);
    cell_count_t result;
    int unsigned length;
    length = is_short ? N_SHORT : N_NORMAL;
    result = '{valid: 1'b0, cells: '0};
    for (int unsigned b = 2; b <= MAX_BITS_PER_CELL; b++) begin
      if ((bits == BPC_W'(b)) && ((length % b) == 0)) begin
        result.valid = 1'b1;
        result.cells = CELL_COUNT_W'(length / b);
      end
    end
    return result;
  endfunction

  localparam int unsigned SELECT_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;

  admit_state_e state_q;
  mgz_lane_e lane_q;
  // the drop fields are served in the idle state
  // verilator lint_off UNUSEDSIGNAL
  mgz_cellin_sat_req_t sat_q;
  // verilator lint_on UNUSEDSIGNAL
  mgz_cellin_mem_req_t mem_q;
  mgz_modcod_entry_t entry_q;
  mgz_code_hdr_t code_hdr_q;
  logic code_bank_q;
  logic table_bank_q;
  logic [BPC_W-1:0] bits_q;
  logic [CELL_COUNT_W-1:0] expected_cells_q;
  mgz_drop_e cause_q;
  logic protocol_q;
  mgz_frame_err_e err_q;
  logic flushed_q;
  logic alloc_hold_q;
  mgz_cellin_grant_t grant_q;
  logic [INDEX_W-1:0] index_q[STREAMS];

  logic [STREAM_W-1:0] stream;
  // only a few fields of the stream are checked
  // verilator lint_off UNUSEDSIGNAL
  mgz_stream_cfg_t stream_cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic [SELECT_W-1:0] select;
  logic [SELECT_W-1:0] select_q;
  // verilator lint_off UNUSEDSIGNAL
  mgz_stream_cfg_t request_cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic stream_exists;
  logic banks_match;
  logic mem_still_eligible;
  logic spend_index;
  mgz_frame_t frame;
  cell_count_t expected;

  assign stream = (lane_q == LANE_SAT) ? sat_q.stream : mem_q.stream;
  assign stream_exists = (32'(stream) < STREAMS);
  assign select = stream_exists ? stream[SELECT_W-1:0] : '0;
  assign stream_cfg = regs_all_stream_cfg[select];

  // The slot request reads the stream's settings and index through a
  // registered copy of the stream select, which keeps the lane and stream
  // choice off the request port. The frame's lane and stream are set in the
  // idle state, at least four cycles before the request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
    end else begin
      select_q <= select;
    end
  end

  assign request_cfg = regs_all_stream_cfg[select_q];

  // lookups
  assign admit_regs_modcod = sat_q.modcod;
  assign admit_regs_code_slot = (lane_q == LANE_SAT) ? entry_q.code_slot : mem_q.code_slot;
  assign admit_regs_table_set = (lane_q == LANE_SAT) ? entry_q.table_set : mem_q.table_set;
  assign admit_regs_tbl_rd_req = (state_q == ADMIT_LOOKUP);
  assign admit_regs_tbl_rd_addr = {regs_admit_table_bank, admit_regs_table_set, TWORD_W'(0)};
  assign banks_match = (regs_admit_code_bank == code_bank_q) && (regs_admit_table_bank == table_bank_q);
  assign expected = cells_per_frame(code_hdr_q.is_short, bits_q);

  assign mem_still_eligible = regs_all_global_cfg.enable && request_cfg.enable
      && (request_cfg.source == LANE_MEM) && !request_cfg.pause && !flushed_q;

  // slot request, valid once the banks are known to be still active and held until accepted
  always_comb begin
    frame = '0;
    frame.stream = stream;
    frame.lane = lane_q;
    frame.index = index_q[select_q];
    frame.modcod = (lane_q == LANE_SAT) ? sat_q.modcod : mem_q.modcod;
    frame.is_short = code_hdr_q.is_short;
    frame.bypass = request_cfg.bypass;
    frame.code_slot = admit_regs_code_slot;
    frame.code_bank = code_bank_q;
    frame.table_set = admit_regs_table_set;
    frame.table_bank = table_bank_q;
    frame.noise_scale = (lane_q == LANE_SAT) ? request_cfg.sat_noise_scale : mem_q.noise_scale;
    frame.iter_cap = request_cfg.iter_cap;
    frame.iter_budget = request_cfg.iter_budget;
    frame.code = code_hdr_q;
  end

  assign admit_pool_alloc_valid = (state_q == ADMIT_ALLOC)
      && (alloc_hold_q || (banks_match && ((lane_q == LANE_SAT) || mem_still_eligible)));
  assign admit_pool_alloc_req = '{frame: frame};

  always_ff @(posedge clk) begin
    if (state_q == ADMIT_MAP) begin
      entry_q <= regs_admit_modcod_entry;
    end
    if (state_q == ADMIT_LOOKUP) begin
      code_hdr_q   <= regs_admit_code_hdr;
      code_bank_q  <= regs_admit_code_bank;
      table_bank_q <= regs_admit_table_bank;
    end
    if (state_q == ADMIT_BITS) begin
      bits_q <= regs_admit_tbl_rd_data[7:4];
    end
    if (state_q == ADMIT_CHECK) begin
      expected_cells_q <= expected.cells;
    end
  end

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ADMIT_IDLE;
      lane_q       <= LANE_SAT;
      sat_q        <= '0;
      mem_q        <= '0;
      cause_q      <= DROP_NO_SLOT;
      protocol_q   <= 1'b0;
      err_q        <= ERR_NONE;
      flushed_q    <= 1'b0;
      alloc_hold_q <= 1'b0;
      grant_q      <= '0;
    end else begin
      if (stream_exists && stream_cfg.flush) begin
        flushed_q <= 1'b1;
      end
      case (state_q)
        ADMIT_IDLE: begin
          flushed_q  <= 1'b0;
          protocol_q <= 1'b0;
          err_q      <= ERR_NONE;
          if (sat_admit_req) begin
            lane_q <= LANE_SAT;
            sat_q  <= sat_admit_req_data;
            if (32'(sat_admit_req_data.stream) >= STREAMS) begin
              protocol_q <= 1'b1;
              state_q    <= ADMIT_DROP;
            end else if (sat_admit_req_data.drop_only) begin
              cause_q <= sat_admit_req_data.cause;
              state_q <= ADMIT_DROP;
            end else begin
              state_q <= ADMIT_MAP;
            end
          end else if (mem_admit_req) begin
            lane_q <= LANE_MEM;
            mem_q <= mem_admit_req_data;
            flushed_q <= (32'(mem_admit_req_data.stream) < STREAMS)
                && regs_all_stream_cfg[mem_admit_req_data.stream[SELECT_W-1:0]].flush;
            state_q <= ADMIT_LOOKUP;
          end
        end
        ADMIT_MAP:    state_q <= ADMIT_LOOKUP;
        ADMIT_LOOKUP: state_q <= ADMIT_WAIT;
        ADMIT_WAIT:   state_q <= ADMIT_BITS;
        ADMIT_BITS:   state_q <= ADMIT_CHECK;
        ADMIT_CHECK: begin
          err_q   <= ERR_NONE;
          state_q <= ADMIT_ALLOC;
          if (lane_q == LANE_SAT) begin
            if (!entry_q.valid || !code_hdr_q.valid || !expected.valid) begin
              cause_q <= DROP_UNMAPPED;
              state_q <= ADMIT_DROP;
            end else if (!regs_all_global_cfg.enable || !stream_cfg.enable
                         || (stream_cfg.source != LANE_SAT)) begin
              cause_q <= DROP_DISABLED;
              state_q <= ADMIT_DROP;
            end else if (stream_cfg.pause) begin
              cause_q <= DROP_PAUSED;
              state_q <= ADMIT_DROP;
            end
          end else if (!code_hdr_q.valid) begin
            err_q <= ERR_CODE_INVALID;
          end else if (!expected.valid || (expected.cells != mem_q.cells)) begin
            err_q <= ERR_CELL_COUNT;
          end
        end
        ADMIT_ALLOC: begin
          if (admit_pool_alloc_valid) begin
            alloc_hold_q <= !pool_admit_alloc_ready;
            if (pool_admit_alloc_ready) begin
              state_q <= ADMIT_RESPONSE;
            end
          end else if (!banks_match) begin
            state_q <= ADMIT_LOOKUP;
          end else begin
            grant_q.outcome <= ADMIT_ABANDONED;
            state_q         <= ADMIT_ANSWER;
          end
        end
        ADMIT_RESPONSE: begin
          if (pool_admit_alloc_rsp_valid) begin
            grant_q.subslot     <= pool_admit_alloc_rsp.subslot;
            grant_q.is_short    <= code_hdr_q.is_short;
            grant_q.k_groups    <= code_hdr_q.k_groups;
            grant_q.noise_scale <= frame.noise_scale;
            grant_q.stream      <= stream;
            grant_q.table_set   <= admit_regs_table_set;
            grant_q.table_bank  <= table_bank_q;
            grant_q.cells       <= (lane_q == LANE_SAT) ? expected_cells_q : mem_q.cells;
            grant_q.err         <= err_q;
            if (pool_admit_alloc_rsp.granted) begin
              grant_q.outcome <= ADMIT_GRANTED;
              state_q         <= ADMIT_ANSWER;
            end else if (lane_q == LANE_SAT) begin
              cause_q <= pool_admit_alloc_rsp.cause;
              state_q <= ADMIT_DROP;
            end else begin
              grant_q.outcome <= ADMIT_RETRY;
              state_q         <= ADMIT_ANSWER;
            end
          end
        end
        ADMIT_DROP: begin
          grant_q.outcome <= ADMIT_DROPPED;
          state_q         <= ADMIT_ANSWER;
        end
        ADMIT_ANSWER: state_q <= ADMIT_IDLE;
        default:      state_q <= ADMIT_IDLE;
      endcase
    end
  end

  assign admit_sat_done = (state_q == ADMIT_ANSWER) && (lane_q == LANE_SAT);
  assign admit_mem_done = (state_q == ADMIT_ANSWER) && (lane_q == LANE_MEM);
  assign admit_lane_grant = grant_q;
  assign admit_idle = (state_q == ADMIT_IDLE);

  // admission and drop at the head, both spend the stream's index
  always_comb begin
    admit_regs_bank_admit = '0;
    admit_regs_evt = '0;
    admit_regs_sat_drop = 1'b0;
    spend_index = 1'b0;
    if ((state_q == ADMIT_RESPONSE) && pool_admit_alloc_rsp_valid && pool_admit_alloc_rsp.granted) begin
      admit_regs_bank_admit = '{
          valid: 1'b1,
          code_slot: admit_regs_code_slot,
          code_bank: code_bank_q,
          table_set: admit_regs_table_set,
          table_bank: table_bank_q
      };
      admit_regs_evt = '{
          valid: 1'b1,
          kind: EVT_FRAME_IN,
          stream: stream,
          cause: DROP_NO_SLOT,
          amount: ITER_W'(1)
      };
      spend_index = 1'b1;
    end
    if ((state_q == ADMIT_DROP) && !protocol_q) begin
      admit_regs_evt = '{
          valid: 1'b1,
          kind: EVT_DROP,
          stream: stream,
          cause: cause_q,
          amount: ITER_W'(1)
      };
      admit_regs_sat_drop = 1'b1;
      spend_index = 1'b1;
    end
  end

  assign admit_regs_sat_protocol = (state_q == ADMIT_DROP) && protocol_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < STREAMS; s++) begin
        index_q[s] <= '0;
      end
    end else if (spend_index && stream_exists) begin
      index_q[select] <= index_q[select] + INDEX_W'(1);
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < STREAMS; s++) begin
      admit_regs_next_index[s] = index_q[s];
    end
  end

endmodule
