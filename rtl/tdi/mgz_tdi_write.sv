module mgz_tdi_write
  import mgz_pkg::*;
  import mgz_tdi_pkg::*;
#(
    parameter  int unsigned STREAMS = 8,
    localparam int unsigned SLOTS   = 2 * STREAMS,
    localparam int unsigned SLOT_W  = $clog2(SLOTS),
    localparam int unsigned BEAT_W  = AXI_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // write jobs in take order
    input logic               take_write_valid,
    input mgz_tdi_write_job_t take_write_job,

    // jobs for the corner turn
    output logic               write_turn_job_valid,
    output mgz_tdi_write_job_t write_turn_job,

    // corner turn
    input  logic              turn_write_fail_valid,
    input  logic [SLOT_W-1:0] turn_write_fail_slot,
    input  logic              turn_write_valid,
    input  logic [BEAT_W-1:0] turn_write_data,
    input  logic              turn_write_last,
    output logic              write_turn_ready,

    // LPDDR writes
    output logic [    AXI_ID_W-1:0] m_ddr_awid,
    output logic [  AXI_ADDR_W-1:0] m_ddr_awaddr,
    output logic [             7:0] m_ddr_awlen,
    output logic [             2:0] m_ddr_awsize,
    output logic [             1:0] m_ddr_awburst,
    output logic [             3:0] m_ddr_awcache,
    output logic [             2:0] m_ddr_awprot,
    output logic                    m_ddr_awvalid,
    input  logic                    m_ddr_awready,
    output logic [  AXI_DATA_W-1:0] m_ddr_wdata,
    output logic [AXI_DATA_W/8-1:0] m_ddr_wstrb,
    output logic                    m_ddr_wlast,
    output logic                    m_ddr_wvalid,
    input  logic                    m_ddr_wready,
    // verilator lint_off UNUSEDSIGNAL
    // one write ID, and OKAY and EXOKAY alike count as success
    input  logic [    AXI_ID_W-1:0] m_ddr_bid,
    input  logic [             1:0] m_ddr_bresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    m_ddr_bvalid,
    output logic                    m_ddr_bready,

    // written TI blocks
    output logic                          write_blocks_done_valid,
    output logic           [STREAM_W-1:0] write_blocks_done_stream,
    output logic                          write_blocks_done_entry,
    output mgz_frame_err_e                write_blocks_done_err
);

  localparam int unsigned BEATS_DEPTH = 2 * 2 * TDI_BURST_BEATS;
  localparam int unsigned BEATS_COUNT_W = $clog2(BEATS_DEPTH + 1);
  localparam int unsigned OUTSTANDING = 32;
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned BEAT_INDEX_W = $clog2(TDI_BURST_BEATS);
  localparam int unsigned BURST_SHIFT = $clog2(TDI_BURST_BYTES);
  localparam int unsigned SENDS_W = $clog2(BEATS_DEPTH / TDI_BURST_BEATS + 2);

  // what the burst side keeps of a job, with its second burst's address, its
  // last band and last burst of a band; the second address is added at the
  // push, so that no adder follows the queue's head
  typedef struct packed {
    logic [STREAM_W-1:0]         stream;
    logic                        entry;
    logic [TDI_BURST_ADDR_W-1:0] base;
    logic [TDI_BURST_ADDR_W-1:0] base_next;
    logic [TDI_BANDS_W-1:0]      band_last;
    logic [TDI_PITCH_W-1:0]      burst_last;
  } burst_job_t;

  // one burst awaiting its response
  typedef struct packed {
    logic                last;
    logic [STREAM_W-1:0] stream;
    logic                entry;
  } response_t;

  typedef struct packed {
    logic              last;
    logic [BEAT_W-1:0] data;
  } beat_t;

  typedef enum logic {
    AW_RUN,
    AW_FLUSH
  } aw_state_e;

  // jobs

  burst_job_t push_job;

  assign push_job = '{
          stream: take_write_job.stream,
          entry: take_write_job.entry,
          base: take_write_job.shape.base,
          base_next: take_write_job.shape.base + 1'b1,
          band_last: take_write_job.shape.bands - 1'b1,
          burst_last: take_write_job.shape.pitch - 1'b1
      };

  assign write_turn_job_valid = take_write_valid;
  assign write_turn_job = take_write_job;

  logic job_valid;
  burst_job_t job;
  logic job_pop;

  // verilator lint_off PINCONNECTEMPTY
  mgz_fifo #(
      .WIDTH($bits(burst_job_t)),
      .DEPTH(SLOTS)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (take_write_valid),
      .push_data (push_job),
      .pop       (job_pop),
      .head_valid(job_valid),
      .head_data (job),
      .count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // band beats

  logic beat_push;
  logic beat_pop;
  logic beat_valid;
  beat_t beat;
  logic [BEATS_COUNT_W-1:0] beat_count;

  assign write_turn_ready = beat_count != BEATS_COUNT_W'(BEATS_DEPTH);
  assign beat_push = turn_write_valid && write_turn_ready;

  mgz_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BEATS_DEPTH)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (beat_push),
      .push_data ({turn_write_last, turn_write_data}),
      .pop       (beat_pop),
      .head_valid(beat_valid),
      .head_data (beat),
      .count     (beat_count)
  );

  // failed copies by job slot, set ahead of the burst side

  logic [SLOT_W-1:0] aw_slot_q;
  logic [SLOTS-1:0] copy_failed_q;
  logic copy_failed;
  logic job_done;

  // A copy error counts from the cycle after it is reported, which keeps the
  // corner turn's queue out of the burst path. The failing beat's band reaches
  // the write side later still, so no burst of it can go out meanwhile.
  assign copy_failed = copy_failed_q[aw_slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_failed_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (turn_write_fail_valid && turn_write_fail_slot == SLOT_W'(slot)) begin
          copy_failed_q[slot] <= 1'b1;
        end else if (job_done && aw_slot_q == SLOT_W'(slot)) begin
          copy_failed_q[slot] <= 1'b0;
        end
      end
    end
  end

  // responses

  logic response_push;
  logic response_pop;
  response_t push_response;
  response_t response;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic response_error;
  logic [OUTSTANDING_W-1:0] blocks_due_q;
  logic response_error_q;
  logic ddr_failed;
  logic bready_q;
  logic error_hold_q;
  logic first_held;

  assign m_ddr_bready   = bready_q;
  assign response_pop   = m_ddr_bvalid && bready_q;
  assign response_error = (m_ddr_bresp != 2'b00);

  // verilator lint_off PINCONNECTEMPTY
  mgz_fifo #(
      .WIDTH($bits(response_t)),
      .DEPTH(OUTSTANDING)
  ) u_responses (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (response_push),
      .push_data (push_response),
      .pop       (response_pop),
      .head_valid(),
      .head_data (response),
      .count     (outstanding)
  );
  // verilator lint_on PINCONNECTEMPTY

  // with no earlier TI block's last burst due, a response belongs to the
  // TI block on the burst side
  assign ddr_failed = response_pop && response_error && blocks_due_q == '0;

  // error hold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_hold_q <= 1'b0;
    end else if (response_pop && response_error) begin
      error_hold_q <= 1'b1;
    end else if (outstanding == '0) begin
      error_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  // bursts

  aw_state_e aw_state_q;
  logic [TDI_BANDS_W-1:0] aw_band_q;
  logic [TDI_PITCH_W-1:0] aw_burst_q;
  logic aw_first_q;
  logic [TDI_BURST_ADDR_W-1:0] aw_next_q;
  logic [TDI_BURST_ADDR_W-1:0] burst_addr;
  mgz_frame_err_e aw_err_q;
  logic awvalid_q;
  logic [AXI_ADDR_W-1:0] awaddr_q;
  logic [BEATS_COUNT_W-1:0] unclaimed_q;
  logic [SENDS_W-1:0] sends_q;
  logic drop_q;
  logic drop_done_q;

  logic aw_free;
  logic burst_raise;
  logic burst_last;
  logic aw_fail;
  logic flush_done;
  logic beat_drop;
  logic send_done;

  assign aw_free = !awvalid_q || m_ddr_awready;
  assign burst_addr = aw_first_q ? job.base : aw_next_q;

  // A TI block whose bursts have all gone out may still fail, and the first
  // burst of the next one then waits for the responses due.
  assign first_held = aw_first_q && (error_hold_q || (response_pop && response_error));
  assign burst_last = aw_band_q == job.band_last && aw_burst_q == job.burst_last;
  assign aw_fail = aw_state_q == AW_RUN && job_valid && (copy_failed || ddr_failed);
  assign burst_raise = aw_state_q == AW_RUN && job_valid && !aw_fail && !first_held && aw_free &&
      unclaimed_q >= BEATS_COUNT_W'(TDI_BURST_BEATS) && outstanding != OUTSTANDING_W'(OUTSTANDING);
  assign flush_done = aw_state_q == AW_FLUSH && drop_done_q && outstanding == '0 && !awvalid_q;
  assign job_done = (burst_raise && burst_last) || flush_done;
  assign job_pop = job_done;

  assign response_push = burst_raise;
  assign push_response = '{last: burst_last, stream: job.stream, entry: job.entry};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_state_q <= AW_RUN;
      aw_slot_q <= '0;
      aw_band_q <= '0;
      aw_burst_q <= '0;
      aw_first_q <= 1'b1;
      aw_next_q <= '0;
      aw_err_q <= ERR_NONE;
      awvalid_q <= 1'b0;
      awaddr_q <= '0;
      blocks_due_q <= '0;
    end else begin
      if (burst_raise) begin
        awvalid_q <= 1'b1;
        awaddr_q  <= AXI_ADDR_W'(burst_addr) << BURST_SHIFT;
      end else if (m_ddr_awready) begin
        awvalid_q <= 1'b0;
      end

      if ((burst_raise && burst_last) != (response_pop && response.last)) begin
        blocks_due_q <= (burst_raise && burst_last) ? blocks_due_q + 1'b1 : blocks_due_q - 1'b1;
      end

      if (job_done) begin
        aw_state_q <= AW_RUN;
        aw_slot_q  <= (aw_slot_q == SLOT_W'(SLOTS - 1)) ? '0 : aw_slot_q + 1'b1;
        aw_band_q  <= '0;
        aw_burst_q <= '0;
        aw_first_q <= 1'b1;
        aw_err_q   <= ERR_NONE;
      end else if (aw_fail) begin
        aw_state_q <= AW_FLUSH;
        aw_err_q   <= copy_failed ? ERR_CELL_READ : ERR_DDR_WRITE;
      end else if (burst_raise) begin
        aw_first_q <= 1'b0;
        aw_next_q  <= aw_first_q ? job.base_next : aw_next_q + 1'b1;
        if (aw_burst_q == job.burst_last) begin
          aw_burst_q <= '0;
          aw_band_q  <= aw_band_q + 1'b1;
        end else begin
          aw_burst_q <= aw_burst_q + 1'b1;
        end
      end
    end
  end

  // write data: claimed beats go out, a failed TI block's others are dropped

  logic wvalid_q;
  logic wlast_q;
  logic [BEAT_W-1:0] wdata_q;
  logic [BEAT_INDEX_W-1:0] w_beat_q;
  logic w_load;

  assign w_load = sends_q != '0 && beat_valid && (!wvalid_q || m_ddr_wready);
  assign beat_drop = sends_q == '0 && drop_q && beat_valid;
  assign beat_pop = w_load || beat_drop;
  assign send_done = w_load && w_beat_q == BEAT_INDEX_W'(TDI_BURST_BEATS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wvalid_q <= 1'b0;
      wlast_q <= 1'b0;
      w_beat_q <= '0;
      sends_q <= '0;
      drop_q <= 1'b0;
      drop_done_q <= 1'b0;
      unclaimed_q <= '0;
    end else begin
      if (w_load) begin
        wvalid_q <= 1'b1;
        wlast_q  <= send_done;
        w_beat_q <= w_beat_q + 1'b1;
      end else if (m_ddr_wready) begin
        wvalid_q <= 1'b0;
        wlast_q  <= 1'b0;
      end

      if (burst_raise != send_done) begin
        sends_q <= burst_raise ? sends_q + 1'b1 : sends_q - 1'b1;
      end

      unclaimed_q <= unclaimed_q + BEATS_COUNT_W'(beat_push) - BEATS_COUNT_W'(beat_drop) -
          (burst_raise ? BEATS_COUNT_W'(TDI_BURST_BEATS) : '0);

      if (aw_fail) begin
        drop_q <= 1'b1;
      end else if (beat_drop && beat.last) begin
        drop_q <= 1'b0;
      end

      if (beat_drop && beat.last) begin
        drop_done_q <= 1'b1;
      end else if (flush_done) begin
        drop_done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      wdata_q <= beat.data;
    end
  end

  // TI blocks written

  logic done_valid_q;
  logic [STREAM_W-1:0] done_stream_q;
  logic done_entry_q;
  mgz_frame_err_e done_err_q;
  logic response_done;

  assign response_done = response_pop && response.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_error_q <= 1'b0;
      done_valid_q <= 1'b0;
      done_stream_q <= '0;
      done_entry_q <= 1'b0;
      done_err_q <= ERR_NONE;
    end else begin
      if (response_done || flush_done) begin
        response_error_q <= 1'b0;
      end else if (response_pop && response_error) begin
        response_error_q <= 1'b1;
      end

      done_valid_q <= response_done || flush_done;
      if (response_done) begin
        done_stream_q <= response.stream;
        done_entry_q  <= response.entry;
        done_err_q    <= (response_error_q || response_error) ? ERR_DDR_WRITE : ERR_NONE;
      end else if (flush_done) begin
        done_stream_q <= job.stream;
        done_entry_q  <= job.entry;
        done_err_q    <= aw_err_q;
      end
    end
  end

  assign write_blocks_done_valid = done_valid_q;
  assign write_blocks_done_stream = done_stream_q;
  assign write_blocks_done_entry = done_entry_q;
  assign write_blocks_done_err = done_err_q;

  // AXI write channels
  assign m_ddr_awid = '0;
  assign m_ddr_awaddr = awaddr_q;
  assign m_ddr_awlen = 8'(TDI_BURST_BEATS - 1);
  assign m_ddr_awsize = 3'($clog2(AXI_DATA_W / 8));
  assign m_ddr_awburst = 2'b01;
  assign m_ddr_awcache = 4'b0011;
  assign m_ddr_awprot = '0;
  assign m_ddr_awvalid = awvalid_q;
  assign m_ddr_wdata = wdata_q;
  assign m_ddr_wstrb = '1;
  assign m_ddr_wlast = wlast_q;
  assign m_ddr_wvalid = wvalid_q;

endmodule
