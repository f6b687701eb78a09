module mgz_cellin_loss
  import mgz_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                lose_cells,
    input logic                lose_start,
    input logic [STREAM_W-1:0] lose_field,
    input logic [ INDEX_W-1:0] lose_count,

    output logic                   marker_due,
    output logic [SAT_TUSER_W-1:0] marker_tuser,
    output logic [           31:0] marker_tdata,
    input  logic                   marker_taken
);

  localparam int unsigned FIELDS = 2 ** STREAM_W;

  // losses not yet written as a marker: cells of the frame in assembly, and a
  // count of lost frame starts for every stream field
  logic lost_cells_q;
  logic [FIELDS-1:0] owed_q;
  logic [INDEX_W-1:0] count_q[FIELDS];

  logic [STREAM_W-1:0] owed_field;
  logic cells_taken;

  assign marker_due = lost_cells_q || (owed_q != '0);

  // the frame in assembly first, then the lowest stream field
  always_comb begin
    owed_field = '0;
    for (int field = FIELDS - 1; field >= 0; field--) begin
      if (owed_q[field]) begin
        owed_field = STREAM_W'(field);
      end
    end
  end

  // a count of 0 stands for 2**INDEX_W frame starts
  assign marker_tuser = lost_cells_q ? '0 : {owed_field, 7'd0, 1'b1};
  assign marker_tdata = lost_cells_q ? '0 : 32'(count_q[owed_field]);
  assign cells_taken  = marker_taken && lost_cells_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_cells_q <= 1'b0;
      owed_q       <= '0;
      for (int field = 0; field < FIELDS; field++) begin
        count_q[field] <= '0;
      end
    end else if (clear) begin
      lost_cells_q <= 1'b0;
      owed_q       <= '0;
    end else begin
      lost_cells_q <= lose_cells || (lost_cells_q && !cells_taken);
      for (int field = 0; field < FIELDS; field++) begin
        logic kept;
        kept = owed_q[field]
            && !(marker_taken && !lost_cells_q && (owed_field == STREAM_W'(field)));
        if (lose_start && (lose_field == STREAM_W'(field))) begin
          owed_q[field]  <= 1'b1;
          count_q[field] <= kept ? count_q[field] + lose_count : lose_count;
        end else begin
          owed_q[field] <= kept;
        end
      end
    end
  end

endmodule
