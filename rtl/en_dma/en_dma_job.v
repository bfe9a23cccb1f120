module en_dma_job #(
    parameter integer INCS  = 10,
    parameter integer DECS  = 3,
    parameter integer ERRS  = 3,
    parameter integer CNT_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              job_start_valid,
    input  wire [       3:0] job_start_job,
    input  wire [  INCS-1:0] inc_valid,
    input  wire [INCS*4-1:0] inc_job,
    input  wire [  DECS-1:0] dec_valid,
    input  wire [DECS*4-1:0] dec_job,
    input  wire [  ERRS-1:0] err_valid,
    input  wire [ERRS*4-1:0] err_job,
    output wire [      15:0] job_busy,
    output reg  [      15:0] job_err
);

  localparam integer INC_W = $clog2(INCS + 1);
  localparam integer DEC_W = $clog2(DECS + 1);

  // events are registered first, then counted per job
  reg [  INCS-1:0] inc_valid_q;
  reg [INCS*4-1:0] inc_job_q;
  reg [  DECS-1:0] dec_valid_q;
  reg [DECS*4-1:0] dec_job_q;
  reg              start_valid_q;
  reg [       3:0] start_job_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_valid_q   <= {INCS{1'b0}};
      dec_valid_q   <= {DECS{1'b0}};
      start_valid_q <= 1'b0;
      inc_job_q     <= {(INCS * 4) {1'b0}};
      dec_job_q     <= {(DECS * 4) {1'b0}};
      start_job_q   <= 4'd0;
    end else begin
      inc_valid_q   <= inc_valid;
      dec_valid_q   <= dec_valid;
      start_valid_q <= job_start_valid;
      inc_job_q     <= inc_job;
      dec_job_q     <= dec_job;
      start_job_q   <= job_start_job;
    end
  end

  genvar j;
  generate
    for (j = 0; j < 16; j = j + 1) begin : g_job
      reg     [CNT_W-1:0] count;
      reg     [INC_W-1:0] incs;
      reg     [DEC_W-1:0] decs;
      integer             n;

      always @* begin
        incs = {INC_W{1'b0}};
        decs = {DEC_W{1'b0}};
        for (n = 0; n < INCS; n = n + 1) begin
          incs = incs + {{(INC_W - 1) {1'b0}}, (inc_valid_q[n] && (inc_job_q[n*4+:4] == j))};
        end
        for (n = 0; n < DECS; n = n + 1) begin
          decs = decs + {{(DEC_W - 1) {1'b0}}, (dec_valid_q[n] && (dec_job_q[n*4+:4] == j))};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count <= {CNT_W{1'b0}};
        end else if (start_valid_q && (start_job_q == j)) begin
          count <= {{(CNT_W - INC_W) {1'b0}}, incs};
        end else begin
          count <= count + {{(CNT_W - INC_W) {1'b0}}, incs} - {{(CNT_W - DEC_W) {1'b0}}, decs};
        end
      end

      assign job_busy[j] = (count != {CNT_W{1'b0}}) || (incs != {INC_W{1'b0}});

      // a start clears the error in the cycle it arrives
      integer m;
      reg     err_set;
      always @* begin
        err_set = 1'b0;
        for (m = 0; m < ERRS; m = m + 1) begin
          err_set = err_set || (err_valid[m] && (err_job[m*4+:4] == j));
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          job_err[j] <= 1'b0;
        end else if (job_start_valid && (job_start_job == j)) begin
          job_err[j] <= 1'b0;
        end else if (err_set) begin
          job_err[j] <= 1'b1;
        end
      end
    end
  endgenerate

endmodule
