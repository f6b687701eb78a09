module mgz_regs_bank
  import mgz_pkg::*;
  import mgz_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register access
    input  logic             [WORD_ADDR_W-1:0] axil_regs_word,
    input  logic             [           31:0] axil_regs_wdata,
    input  mgz_regs_region_e                   axil_regs_region,
    input  logic                               axil_regs_decode,
    input  logic                               regs_bank_hdr_write,
    input  logic                               regs_bank_modcod_write,
    input  logic                               regs_bank_code_commit,
    input  logic                               regs_bank_table_commit,
    output logic             [           31:0] bank_regs_rdata,
    output logic             [ CODE_SLOTS-1:0] bank_regs_code_active,
    output logic             [ TABLE_SETS-1:0] bank_regs_table_active,
    output logic                               bank_regs_hdr_in_use,
    output logic                               bank_regs_table_in_use,
    output logic                               bank_regs_desc_in_use,

    // lookups for the cell input unit
    input  logic              [  CODE_W-1:0] cellin_regs_code_slot,
    output mgz_code_hdr_t                    regs_cellin_code_hdr,
    output logic                             regs_cellin_code_bank,
    input  logic              [  TSET_W-1:0] cellin_regs_table_set,
    output logic                             regs_cellin_table_bank,
    input  logic              [MODCOD_W-1:0] cellin_regs_modcod,
    output mgz_modcod_entry_t                regs_cellin_modcod_entry,

    // bank use
    input mgz_bank_use_t cellin_regs_bank_admit,
    input mgz_bank_use_t pool_regs_bank_release
);

  mgz_code_hdr_t [CODE_BANKS-1:0] hdr_q;
  mgz_modcod_entry_t [MODCOD_ENTRIES-1:0] modcod_q;
  logic [CODE_SLOTS-1:0] code_active_q;
  logic [TABLE_SETS-1:0] table_active_q;
  logic [CODE_BANKS-1:0][INFLIGHT_W-1:0] code_inflight_q;
  logic [TABLE_BANKS-1:0][INFLIGHT_W-1:0] table_inflight_q;
  logic [CODE_BANKS-1:0] code_admit;
  logic [CODE_BANKS-1:0] code_release;
  logic [TABLE_BANKS-1:0] table_admit;
  logic [TABLE_BANKS-1:0] table_release;
  logic [CODE_BANKS-1:0] code_held;
  logic [TABLE_BANKS-1:0] table_held;
  logic [CODE_BANKS-1:0] desc_guarded;
  logic [BANK_W-1:0] code_admit_bank;
  logic [BANK_W-1:0] table_admit_bank;
  logic [CODE_BANKS-1:0] range_hit;
  logic [CODE_BANKS-1:0] range_hit_q;
  logic [31:0] rdata;
  logic [31:0] rdata_q;
  logic hdr_write_q;
  logic [BANK_W-1:0] hdr_bank_q;
  logic [2:0] hdr_word_q;
  logic [31:0] hdr_wdata_q;

  logic [BANK_W-1:0] hdr_bank;
  logic [2:0] hdr_word;
  logic [BANK_W-1:0] table_bank;
  logic [DESC_ADDR_W-1:0] desc_entry;
  logic [BANK_W-1:0] inflight_bank;
  logic [MODCOD_W-1:0] modcod_entry;
  logic [CODE_W-1:0] commit_slot;
  logic [TSET_W-1:0] commit_set;

  assign hdr_bank = axil_regs_word[8:3];
  assign hdr_word = axil_regs_word[2:0];
  assign table_bank = axil_regs_word[11:6];
  assign desc_entry = axil_regs_word[13:0];
  assign inflight_bank = axil_regs_word[5:0];
  assign modcod_entry = axil_regs_word[6:0];
  assign commit_slot = axil_regs_wdata[CODE_W-1:0];
  assign commit_set = axil_regs_wdata[TSET_W-1:0];

  // code-slot headers; the accepted write is registered and lands a cycle
  // later, in the cycle its response is sent, because the refusal check and
  // the write enables of all banks do not fit in one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_write_q <= 1'b0;
      hdr_bank_q  <= '0;
      hdr_word_q  <= '0;
      hdr_wdata_q <= '0;
    end else begin
      hdr_write_q <= regs_bank_hdr_write;
      if (regs_bank_hdr_write) begin
        hdr_bank_q  <= hdr_bank;
        hdr_word_q  <= hdr_word;
        hdr_wdata_q <= axil_regs_wdata;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_q <= '0;
    end else if (hdr_write_q) begin
      case (hdr_word_q)
        3'd0: begin
          hdr_q[hdr_bank_q].valid <= hdr_wdata_q[0];
          hdr_q[hdr_bank_q].is_short <= hdr_wdata_q[1];
          hdr_q[hdr_bank_q].ms_mode <= mgz_minsum_e'(hdr_wdata_q[2]);
          hdr_q[hdr_bank_q].ms_param <= hdr_wdata_q[7:4];
          hdr_q[hdr_bank_q].t <= hdr_wdata_q[11:8];
        end
        3'd1: begin
          hdr_q[hdr_bank_q].desc_base  <= hdr_wdata_q[13:0];
          hdr_q[hdr_bank_q].desc_count <= hdr_wdata_q[30:16];
        end
        3'd2: begin
          hdr_q[hdr_bank_q].layers   <= hdr_wdata_q[7:0];
          hdr_q[hdr_bank_q].k_groups <= hdr_wdata_q[15:8];
        end
        3'd3: begin
          hdr_q[hdr_bank_q].n_bch <= hdr_wdata_q[15:0];
          hdr_q[hdr_bank_q].k_bch <= hdr_wdata_q[31:16];
        end
        default: begin
        end
      endcase
    end
  end

  // modcod map
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      modcod_q <= '0;
    end else if (regs_bank_modcod_write) begin
      modcod_q[modcod_entry].code_slot <= axil_regs_wdata[4:0];
      modcod_q[modcod_entry].table_set <= axil_regs_wdata[12:8];
      modcod_q[modcod_entry].valid <= axil_regs_wdata[31];
    end
  end

  // active banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_active_q <= '0;
    end else if (regs_bank_code_commit) begin
      code_active_q[commit_slot] <= !code_active_q[commit_slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_active_q <= '0;
    end else if (regs_bank_table_commit) begin
      table_active_q[commit_set] <= !table_active_q[commit_set];
    end
  end

  // one-hot bank selects of the admission and the release
  assign code_admit = cellin_regs_bank_admit.valid
      ? (CODE_BANKS'(1) << {cellin_regs_bank_admit.code_slot, cellin_regs_bank_admit.code_bank})
      : '0;
  assign table_admit = cellin_regs_bank_admit.valid
      ? (TABLE_BANKS'(1) << {cellin_regs_bank_admit.table_set, cellin_regs_bank_admit.table_bank})
      : '0;
  assign code_release = pool_regs_bank_release.valid
      ? (CODE_BANKS'(1) << {pool_regs_bank_release.code_slot, pool_regs_bank_release.code_bank})
      : '0;
  assign table_release = pool_regs_bank_release.valid
      ? (TABLE_BANKS'(1) << {pool_regs_bank_release.table_set, pool_regs_bank_release.table_bank})
      : '0;

  // in-flight counts, an admission and a release may meet on one bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_inflight_q  <= '0;
      table_inflight_q <= '0;
    end else begin
      for (int unsigned b = 0; b < CODE_BANKS; b++) begin
        if (code_admit[b] && !code_release[b]) begin
          code_inflight_q[b] <= code_inflight_q[b] + 1'b1;
        end else if (!code_admit[b] && code_release[b]) begin
          code_inflight_q[b] <= code_inflight_q[b] - 1'b1;
        end
      end
      for (int unsigned b = 0; b < TABLE_BANKS; b++) begin
        if (table_admit[b] && !table_release[b]) begin
          table_inflight_q[b] <= table_inflight_q[b] + 1'b1;
        end else if (!table_admit[b] && table_release[b]) begin
          table_inflight_q[b] <= table_inflight_q[b] - 1'b1;
        end
      end
    end
  end

  // a bank is in use while active, while frames hold it, and in the cycle a
  // frame is admitted on it; the admission is compared with the bank of the
  // access rather than decoded, since it arrives late in the cycle
  always_comb begin
    for (int unsigned b = 0; b < CODE_BANKS; b++) begin
      code_held[b] = (code_active_q[b/2] == b[0]) || (code_inflight_q[b] != '0);
    end
    for (int unsigned b = 0; b < TABLE_BANKS; b++) begin
      table_held[b] = (table_active_q[b/2] == b[0]) || (table_inflight_q[b] != '0);
    end
  end

  assign code_admit_bank  = {cellin_regs_bank_admit.code_slot, cellin_regs_bank_admit.code_bank};
  assign table_admit_bank = {cellin_regs_bank_admit.table_set, cellin_regs_bank_admit.table_bank};

  // descriptor ranges of all banks, compared in parallel
  always_comb begin
    for (int unsigned b = 0; b < CODE_BANKS; b++) begin
      logic [DESC_ADDR_W:0] distance;
      distance = {1'b0, desc_entry} - {1'b0, hdr_q[b].desc_base};
      range_hit[b] = !distance[DESC_ADDR_W]
          && ({1'b0, distance[DESC_ADDR_W-1:0]} < hdr_q[b].desc_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_hit_q <= '0;
    end else if (axil_regs_decode) begin
      range_hit_q <= range_hit;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < CODE_BANKS; b++) begin
      desc_guarded[b] = range_hit_q[b] && hdr_q[b].valid;
    end
  end

  assign bank_regs_desc_in_use = |(desc_guarded & code_held)
      || (cellin_regs_bank_admit.valid && desc_guarded[code_admit_bank]);
  assign bank_regs_hdr_in_use = code_held[hdr_bank]
      || (cellin_regs_bank_admit.valid && (code_admit_bank == hdr_bank));
  assign bank_regs_table_in_use = table_held[table_bank]
      || (cellin_regs_bank_admit.valid && (table_admit_bank == table_bank));

  // register read
  always_comb begin
    rdata = '0;
    case (axil_regs_region)
      REGION_CODE_INFLIGHT: begin
        rdata[INFLIGHT_W-1:0] = code_inflight_q[inflight_bank];
      end
      REGION_TABLE_INFLIGHT: begin
        rdata[INFLIGHT_W-1:0] = table_inflight_q[inflight_bank];
      end
      REGION_MODCOD: begin
        rdata[4:0]  = modcod_q[modcod_entry].code_slot;
        rdata[12:8] = modcod_q[modcod_entry].table_set;
        rdata[31]   = modcod_q[modcod_entry].valid;
      end
      REGION_CODE_HDR: begin
        case (hdr_word)
          3'd0: begin
            rdata[0] = hdr_q[hdr_bank].valid;
            rdata[1] = hdr_q[hdr_bank].is_short;
            rdata[2] = hdr_q[hdr_bank].ms_mode;
            rdata[7:4] = hdr_q[hdr_bank].ms_param;
            rdata[11:8] = hdr_q[hdr_bank].t;
          end
          3'd1: begin
            rdata[13:0]  = hdr_q[hdr_bank].desc_base;
            rdata[30:16] = hdr_q[hdr_bank].desc_count;
          end
          3'd2: begin
            rdata[7:0]  = hdr_q[hdr_bank].layers;
            rdata[15:8] = hdr_q[hdr_bank].k_groups;
          end
          3'd3: begin
            rdata[15:0]  = hdr_q[hdr_bank].n_bch;
            rdata[31:16] = hdr_q[hdr_bank].k_bch;
          end
          default: begin
          end
        endcase
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (axil_regs_decode) begin
      rdata_q <= rdata;
    end
  end

  assign bank_regs_rdata = rdata_q;
  assign bank_regs_code_active = code_active_q;
  assign bank_regs_table_active = table_active_q;

  // lookups
  assign regs_cellin_code_bank = code_active_q[cellin_regs_code_slot];
  assign regs_cellin_code_hdr = hdr_q[{
    cellin_regs_code_slot, code_active_q[cellin_regs_code_slot]
  }];
  assign regs_cellin_table_bank = table_active_q[cellin_regs_table_set];
  assign regs_cellin_modcod_entry = modcod_q[cellin_regs_modcod];

endmodule
