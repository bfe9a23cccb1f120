module en_tier #(
    parameter integer POOLS       = 16,
    parameter integer STORE_DEPTH = 384,
    parameter integer PREFETCH    = 64,
    parameter integer SETS        = 16,
    parameter integer SLOTS       = 20,
    parameter integer BEATS       = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire        treg_valid,
    input  wire        treg_write,
    input  wire [15:0] treg_addr,
    input  wire [31:0] treg_wdata,
    output reg         treg_done,
    output reg  [31:0] treg_rdata,
    output reg         treg_err,

    input  wire        adm_valid,
    output wire        adm_ready,
    input  wire [ 3:0] adm_job,
    input  wire [ 5:0] adm_queue,
    input  wire [31:0] adm_len,
    input  wire [63:0] adm_ctime,
    input  wire [ 5:0] adm_policy,
    input  wire [63:0] adm_sgl,
    input  wire [15:0] adm_sglcnt,
    input  wire [63:0] adm_rec,

    input  wire        madm_valid,
    output wire        madm_ready,
    input  wire [ 3:0] madm_job,
    input  wire [ 5:0] madm_policy,
    input  wire [31:0] madm_len,
    input  wire [63:0] madm_ctime,
    input  wire [31:0] madm_clen,
    input  wire [ 1:0] madm_tier,
    input  wire        madm_fmt,
    input  wire [63:0] madm_rec,

    output wire       mres_valid,
    input  wire       mres_ready,
    output wire [3:0] mres_job,
    output wire [7:0] mres_status,
    output wire [1:0] mres_tier,
    output wire [2:0] mres_profile,
    output wire [1:0] mres_unit,
    output wire [3:0] mres_pool,
    output wire [4:0] mres_k,
    output wire [2:0] mres_m,
    output wire       mres_fmt,

    output wire       tcpl_valid,
    input  wire       tcpl_ready,
    output wire [3:0] tcpl_job,
    output wire [7:0] tcpl_status,

    output wire        splan_valid,
    input  wire        splan_ready,
    output wire [ 3:0] splan_job,
    output wire [31:0] splan_len,
    output wire [63:0] splan_sgl,
    output wire [15:0] splan_sglcnt,

    output wire        wplan_valid,
    input  wire        wplan_ready,
    output wire [ 3:0] wplan_job,
    output wire [ 4:0] wplan_k,
    output wire [ 2:0] wplan_m,
    output wire [ 2:0] wplan_l,
    output wire [ 2:0] wplan_profile,
    output wire [ 1:0] wplan_unit,
    output wire [ 3:0] wplan_pool,
    output wire [ 1:0] wplan_tier,
    output wire [ 5:0] wplan_policy,
    output wire [31:0] wplan_len,
    output wire [63:0] wplan_ctime,
    output wire [63:0] wplan_rec,
    output wire        wplan_mig,
    output wire        wplan_fmt,

    output wire        whdl_valid,
    input  wire        whdl_ready,
    output wire [63:0] whdl_handle,
    output wire        whdl_last,

    input wire       jrel_valid,
    input wire [3:0] jrel_job,
    input wire       jrel_abort,

    output wire [ 7:0] prof_busy,
    input  wire [39:0] prof_cfg_k,
    input  wire [23:0] prof_cfg_m,
    input  wire [23:0] prof_cfg_l,
    input  wire [ 7:0] prof_cfg_valid,

    output wire         rd_cmd_valid,
    input  wire         rd_cmd_ready,
    output wire [ 63:0] rd_cmd_addr,
    output wire [ 23:0] rd_cmd_len,
    output wire [  3:0] rd_cmd_job,
    output wire         rd_cmd_tagged,
    output wire         rd_cmd_eop,
    input  wire         rd_dat_valid,
    input  wire [511:0] rd_dat_data,
    input  wire [  6:0] rd_dat_bytes,
    input  wire         rd_dat_eop,
    input  wire         rd_dat_err,
    output wire         rd_credit
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // register regions
  localparam [1:0] REG_BAD = 2'd0;
  localparam [1:0] REG_CLOCK = 2'd1;
  localparam [1:0] REG_POLICY = 2'd2;
  localparam [1:0] REG_POOL = 2'd3;
  localparam [5:0] POOL_PAGES = 6'b0011_00;

  // clock, 48.16 with the fraction hidden
  reg [63:0] clk_now;
  reg [15:0] clk_frac;
  reg [31:0] clk_inc;
  reg [31:0] clk_stage_lo;
  reg [31:0] clk_hi_read;
  wire [32:0] clk_low_sum = {1'b0, clk_now[15:0], clk_frac} + {1'b0, clk_inc};
  wire [47:0] clk_high_up = clk_now[63:16] + 48'd1;

  // register requests
  reg tr_pending;
  reg tr_write;
  reg [11:0] tr_addr;
  reg [31:0] tr_wdata;
  reg [1:0] tr_region;
  reg clk_done;
  reg [31:0] clk_rdata;
  reg clk_err;
  wire clk_hit = tr_pending && (tr_region == REG_CLOCK);
  wire bad_hit = tr_pending && (tr_region == REG_BAD);
  wire pol_valid = tr_pending && (tr_region == REG_POLICY);
  wire pool_valid = tr_pending && (tr_region == REG_POOL);
  wire clk_lo_sel = (tr_addr[4:2] == EN_R_CLK_LO[4:2]);
  wire clk_hi_sel = (tr_addr[4:2] == EN_R_CLK_HI[4:2]);
  wire clk_inc_sel = (tr_addr[4:2] == EN_R_CLK_INC[4:2]);

  // the carry into the high half is found a cycle early, so the 32-bit add does not steer the
  // 48-bit high half in the same cycle: the next carry is that of low + 2 * inc less this one
  reg clk_carry;
  // verilator lint_off UNUSEDSIGNAL
  // only the carries of these sums are used
  wire [33:0] clk_low_twice = {2'b00, clk_now[15:0], clk_frac} + {2'b00, clk_inc} +
      {2'b00, clk_inc};
  wire [33:0] clk_low_renew = {2'b00, clk_now[15:0], clk_frac} + {2'b00, clk_inc} +
      {2'b00, tr_wdata};
  wire [32:0] clk_load_sum = {1'b0, clk_stage_lo[15:0], 16'd0} + {1'b0, clk_inc};
  // verilator lint_on UNUSEDSIGNAL
  wire        clk_carry_next = (clk_low_twice[33:32] == 2'd2) ||
      ((clk_low_twice[33:32] == 2'd1) && !clk_low_sum[32]);
  wire        clk_carry_renew = (clk_low_renew[33:32] == 2'd2) ||
      ((clk_low_renew[33:32] == 2'd1) && !clk_low_sum[32]);

  wire polreg_done;
  wire [31:0] polreg_rdata;
  wire polreg_err;
  wire preg_done;
  wire [31:0] preg_rdata;
  wire preg_err;

  // admission and pools
  wire [3:0] pq_pool;
  wire [4:0] pq_need;
  wire pq_lock;
  wire pq_ok;
  wire [17:0] pq_avail;
  wire pq_serve;
  wire pq_live;
  wire pq_wait;
  wire [31:0] pq_bufsize;
  wire alloc_start;
  wire [3:0] alloc_job;
  wire [2:0] alloc_profile;
  wire alloc_busy;
  wire [7:0] adm_prof_busy;
  wire [7:0] pool_prof_busy;

  // request decode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_pending <= 1'b0;
      tr_write   <= 1'b0;
      tr_addr    <= 12'd0;
      tr_wdata   <= 32'd0;
      tr_region  <= REG_BAD;
    end else begin
      tr_pending <= treg_valid;
      if (treg_valid) begin
        tr_write <= treg_write;
        tr_addr  <= treg_addr[11:0];
        tr_wdata <= treg_wdata;
        if ((treg_addr[15:4] == EN_R_CLK_LO[15:4]) && (treg_addr[3:2] != 2'b11)) begin
          tr_region <= REG_CLOCK;
        end else if (treg_addr[15:12] == EN_R_P_BASE[15:12]) begin
          tr_region <= REG_POLICY;
        end else if (treg_addr[15:10] == POOL_PAGES) begin
          tr_region <= REG_POOL;
        end else begin
          tr_region <= REG_BAD;
        end
      end
    end
  end

  // clock registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_now      <= 64'd0;
      clk_frac     <= 16'd0;
      clk_carry    <= 1'b0;
      clk_inc      <= 32'd0;
      clk_stage_lo <= 32'd0;
      clk_hi_read  <= 32'd0;
      clk_done     <= 1'b0;
      clk_rdata    <= 32'd0;
      clk_err      <= 1'b0;
    end else begin
      clk_done <= clk_hit || bad_hit;
      clk_err  <= bad_hit;
      if (clk_hit && tr_write && clk_hi_sel) begin
        clk_now   <= {tr_wdata, clk_stage_lo};
        clk_frac  <= 16'd0;
        clk_carry <= clk_load_sum[32];
      end else begin
        clk_now   <= {clk_carry ? clk_high_up : clk_now[63:16], clk_low_sum[31:16]};
        clk_frac  <= clk_low_sum[15:0];
        clk_carry <= (clk_hit && tr_write && clk_inc_sel) ? clk_carry_renew : clk_carry_next;
      end
      if (clk_hit && tr_write && clk_lo_sel) begin
        clk_stage_lo <= tr_wdata;
      end
      if (clk_hit && tr_write && clk_inc_sel) begin
        clk_inc <= tr_wdata;
      end
      if (clk_hit && !tr_write && clk_lo_sel) begin
        clk_hi_read <= clk_now[63:32];
      end
      if (clk_hit || bad_hit) begin
        if (tr_write || bad_hit) begin
          clk_rdata <= 32'd0;
        end else if (clk_lo_sel) begin
          clk_rdata <= clk_now[31:0];
        end else if (clk_hi_sel) begin
          clk_rdata <= clk_hi_read;
        end else begin
          clk_rdata <= clk_inc;
        end
      end
    end
  end

  // responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      treg_done  <= 1'b0;
      treg_rdata <= 32'd0;
      treg_err   <= 1'b0;
    end else begin
      treg_done <= clk_done || polreg_done || preg_done;
      if (clk_done) begin
        treg_rdata <= clk_rdata;
        treg_err   <= clk_err;
      end else if (polreg_done) begin
        treg_rdata <= polreg_err ? 32'd0 : polreg_rdata;
        treg_err   <= polreg_err;
      end else if (preg_done) begin
        treg_rdata <= preg_rdata;
        treg_err   <= preg_err;
      end
    end
  end

  en_tier_adm u_adm (
      .clk           (clk),
      .rst_n         (rst_n),
      .polreg_valid  (pol_valid),
      .polreg_write  (tr_write),
      .polreg_policy (tr_addr[11:6]),
      .polreg_offset (tr_addr[5:0]),
      .polreg_wdata  (tr_wdata),
      .polreg_done   (polreg_done),
      .polreg_rdata  (polreg_rdata),
      .polreg_err    (polreg_err),
      .now           (clk_now),
      .adm_valid     (adm_valid),
      .adm_ready     (adm_ready),
      .adm_job       (adm_job),
      .adm_queue     (adm_queue),
      .adm_len       (adm_len),
      .adm_ctime     (adm_ctime),
      .adm_policy    (adm_policy),
      .adm_sgl       (adm_sgl),
      .adm_sglcnt    (adm_sglcnt),
      .adm_rec       (adm_rec),
      .madm_valid    (madm_valid),
      .madm_ready    (madm_ready),
      .madm_job      (madm_job),
      .madm_policy   (madm_policy),
      .madm_len      (madm_len),
      .madm_ctime    (madm_ctime),
      .madm_clen     (madm_clen),
      .madm_tier     (madm_tier),
      .madm_fmt      (madm_fmt),
      .madm_rec      (madm_rec),
      .mres_valid    (mres_valid),
      .mres_ready    (mres_ready),
      .mres_job      (mres_job),
      .mres_status   (mres_status),
      .mres_tier     (mres_tier),
      .mres_profile  (mres_profile),
      .mres_unit     (mres_unit),
      .mres_pool     (mres_pool),
      .mres_k        (mres_k),
      .mres_m        (mres_m),
      .mres_fmt      (mres_fmt),
      .tcpl_valid    (tcpl_valid),
      .tcpl_ready    (tcpl_ready),
      .tcpl_job      (tcpl_job),
      .tcpl_status   (tcpl_status),
      .splan_valid   (splan_valid),
      .splan_ready   (splan_ready),
      .splan_job     (splan_job),
      .splan_len     (splan_len),
      .splan_sgl     (splan_sgl),
      .splan_sglcnt  (splan_sglcnt),
      .wplan_valid   (wplan_valid),
      .wplan_ready   (wplan_ready),
      .wplan_job     (wplan_job),
      .wplan_k       (wplan_k),
      .wplan_m       (wplan_m),
      .wplan_l       (wplan_l),
      .wplan_profile (wplan_profile),
      .wplan_unit    (wplan_unit),
      .wplan_pool    (wplan_pool),
      .wplan_tier    (wplan_tier),
      .wplan_policy  (wplan_policy),
      .wplan_len     (wplan_len),
      .wplan_ctime   (wplan_ctime),
      .wplan_rec     (wplan_rec),
      .wplan_mig     (wplan_mig),
      .wplan_fmt     (wplan_fmt),
      .prof_cfg_k    (prof_cfg_k),
      .prof_cfg_m    (prof_cfg_m),
      .prof_cfg_l    (prof_cfg_l),
      .prof_cfg_valid(prof_cfg_valid),
      .pq_pool       (pq_pool),
      .pq_need       (pq_need),
      .pq_lock       (pq_lock),
      .pq_ok         (pq_ok),
      .pq_avail      (pq_avail),
      .pq_serve      (pq_serve),
      .pq_live       (pq_live),
      .pq_wait       (pq_wait),
      .pq_bufsize    (pq_bufsize),
      .alloc_start   (alloc_start),
      .alloc_job     (alloc_job),
      .alloc_profile (alloc_profile),
      .alloc_busy    (alloc_busy),
      .adm_prof_busy (adm_prof_busy)
  );

  en_tier_pool #(
      .POOLS      (POOLS),
      .STORE_DEPTH(STORE_DEPTH),
      .PREFETCH   (PREFETCH),
      .SETS       (SETS),
      .SLOTS      (SLOTS),
      .BEATS      (BEATS)
  ) u_pool (
      .clk           (clk),
      .rst_n         (rst_n),
      .preg_valid    (pool_valid),
      .preg_write    (tr_write),
      .preg_pool     (tr_addr[9:6]),
      .preg_offset   (tr_addr[5:0]),
      .preg_wdata    (tr_wdata),
      .preg_done     (preg_done),
      .preg_rdata    (preg_rdata),
      .preg_err      (preg_err),
      .pq_pool       (pq_pool),
      .pq_need       (pq_need),
      .pq_lock       (pq_lock),
      .pq_ok         (pq_ok),
      .pq_avail      (pq_avail),
      .pq_serve      (pq_serve),
      .pq_live       (pq_live),
      .pq_wait       (pq_wait),
      .pq_bufsize    (pq_bufsize),
      .alloc_start   (alloc_start),
      .alloc_job     (alloc_job),
      .alloc_profile (alloc_profile),
      .alloc_busy    (alloc_busy),
      .whdl_valid    (whdl_valid),
      .whdl_ready    (whdl_ready),
      .whdl_handle   (whdl_handle),
      .whdl_last     (whdl_last),
      .jrel_valid    (jrel_valid),
      .jrel_job      (jrel_job),
      .jrel_abort    (jrel_abort),
      .pool_prof_busy(pool_prof_busy),
      .rd_cmd_valid  (rd_cmd_valid),
      .rd_cmd_ready  (rd_cmd_ready),
      .rd_cmd_addr   (rd_cmd_addr),
      .rd_cmd_len    (rd_cmd_len),
      .rd_cmd_job    (rd_cmd_job),
      .rd_cmd_tagged (rd_cmd_tagged),
      .rd_cmd_eop    (rd_cmd_eop),
      .rd_dat_valid  (rd_dat_valid),
      .rd_dat_data   (rd_dat_data),
      .rd_dat_bytes  (rd_dat_bytes),
      .rd_dat_eop    (rd_dat_eop),
      .rd_dat_err    (rd_dat_err),
      .rd_credit     (rd_credit)
  );

  assign prof_busy = pool_prof_busy | adm_prof_busy;

endmodule
