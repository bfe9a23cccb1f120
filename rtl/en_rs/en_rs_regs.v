module en_rs_regs (
    input clk,
    input rst_n,

    // register access
    input             creg_valid,
    input             creg_write,
    // verilator lint_off UNUSEDSIGNAL
    // byte lanes of the address are ignored
    input      [15:0] creg_addr,
    // verilator lint_on UNUSEDSIGNAL
    input      [31:0] creg_wdata,
    output reg        creg_done,
    output reg [31:0] creg_rdata,
    output reg        creg_err,

    // profile use and configuration
    input  [   7:0] prof_busy,
    output [  39:0] prof_cfg_k,
    output [  23:0] prof_cfg_m,
    output [  23:0] prof_cfg_l,
    output [   7:0] prof_cfg_valid,
    output [4095:0] prof_coef,
    output [ 511:0] prof_support,

    // accepted writes, per profile
    output       flush_valid,
    output [2:0] flush_profile
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ROWS = EN_M_MAX;
  localparam integer COEF_WORDS = EN_PROFILES * ROWS * 4;

  // register page decode
  localparam [4:0] PAGE_HI = 5'b01000;
  localparam [EN_K_W-1:0] K_MAX = EN_K_MAX[EN_K_W-1:0];
  localparam [EN_M_W-1:0] M_MAX = EN_M_MAX[EN_M_W-1:0];
  localparam [5:0] OFF_CFG = 6'd0;
  localparam [1:0] OFF_COEF_HI = 2'b01;
  localparam integer CFG_K_LSB = 0;
  localparam integer CFG_M_LSB = 8;
  localparam integer CFG_L_LSB = 16;

  integer i;
  genvar gp, gr, gj;

  reg [EN_K_W-1:0] cfg_k[0:EN_PROFILES-1];
  reg [EN_M_W-1:0] cfg_m[0:EN_PROFILES-1];
  reg [EN_M_W-1:0] cfg_l[0:EN_PROFILES-1];
  reg [31:0] coef_word[0:COEF_WORDS-1];

  wire [2:0] creg_profile = creg_addr[10:8];
  wire [5:0] creg_offset = creg_addr[7:2];
  wire creg_page_ok = creg_addr[15:11] == PAGE_HI;
  wire creg_is_cfg = creg_page_ok && creg_offset == OFF_CFG;
  wire creg_is_coef = creg_page_ok && creg_offset[5:4] == OFF_COEF_HI;
  wire [6:0] creg_coef_idx = {creg_profile, creg_offset[3:0]};
  wire creg_busy = prof_busy[creg_profile];
  wire creg_wr_ok = creg_write && !creg_busy && (creg_is_cfg || creg_is_coef);

  assign flush_valid   = creg_valid && creg_wr_ok;
  assign flush_profile = creg_profile;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < EN_PROFILES; i = i + 1) begin
        cfg_k[i] <= {EN_K_W{1'b0}};
        cfg_m[i] <= {EN_M_W{1'b0}};
        cfg_l[i] <= {EN_M_W{1'b0}};
      end
      for (i = 0; i < COEF_WORDS; i = i + 1) begin
        coef_word[i] <= 32'd0;
      end
    end else if (creg_valid && creg_wr_ok) begin
      if (creg_is_cfg) begin
        cfg_k[creg_profile] <= creg_wdata[CFG_K_LSB+:EN_K_W];
        cfg_m[creg_profile] <= creg_wdata[CFG_M_LSB+:EN_M_W];
        cfg_l[creg_profile] <= creg_wdata[CFG_L_LSB+:EN_M_W];
      end else begin
        coef_word[creg_coef_idx] <= creg_wdata;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      creg_done  <= 1'b0;
      creg_rdata <= 32'd0;
      creg_err   <= 1'b0;
    end else begin
      creg_done  <= creg_valid;
      creg_rdata <= 32'd0;
      creg_err   <= 1'b0;
      if (creg_valid) begin
        if (creg_write) begin
          creg_err <= !creg_wr_ok;
        end else if (creg_is_cfg) begin
          creg_rdata[CFG_K_LSB+:EN_K_W] <= cfg_k[creg_profile];
          creg_rdata[CFG_M_LSB+:EN_M_W] <= cfg_m[creg_profile];
          creg_rdata[CFG_L_LSB+:EN_M_W] <= cfg_l[creg_profile];
        end else if (creg_is_coef) begin
          creg_rdata <= coef_word[creg_coef_idx];
        end else begin
          creg_err <= 1'b1;
        end
      end
    end
  end

  generate
    for (gp = 0; gp < EN_PROFILES; gp = gp + 1) begin : g_cfg
      assign prof_cfg_k[gp*EN_K_W+:EN_K_W] = cfg_k[gp];
      assign prof_cfg_m[gp*EN_M_W+:EN_M_W] = cfg_m[gp];
      assign prof_cfg_l[gp*EN_M_W+:EN_M_W] = cfg_l[gp];
      assign prof_cfg_valid[gp] = cfg_k[gp] != {EN_K_W{1'b0}} && cfg_k[gp] <= K_MAX &&
          cfg_m[gp] <= M_MAX && cfg_l[gp] <= cfg_m[gp];
    end
    for (gp = 0; gp < COEF_WORDS; gp = gp + 1) begin : g_coef
      assign prof_coef[32*gp+:32] = coef_word[gp];
    end

    // row supports straight from the coefficient and k flops, one small gate tree per bit,
    // because they cross the chip to en_get
    for (gp = 0; gp < EN_PROFILES; gp = gp + 1) begin : g_support
      for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_row
        for (gj = 0; gj < EN_K_MAX; gj = gj + 1) begin : g_shard
          wire [7:0] coef = coef_word[ROWS*4*gp+4*gr+gj/4][8*(gj%4)+:8];
          wire [EN_K_W-1:0] shard = gj;
          assign prof_support[64*gp+16*gr+gj] = |coef && shard < cfg_k[gp];
        end
      end
    end
  endgenerate

endmodule
