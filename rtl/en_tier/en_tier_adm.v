module en_tier_adm (
    input wire clk,
    input wire rst_n,

    input  wire        polreg_valid,
    input  wire        polreg_write,
    input  wire [ 5:0] polreg_policy,
    // verilator lint_off UNUSEDSIGNAL
    // registers are word aligned
    input  wire [ 5:0] polreg_offset,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [31:0] polreg_wdata,
    output reg         polreg_done,
    output wire [31:0] polreg_rdata,
    output reg         polreg_err,

    input wire [63:0] now,

    input  wire        adm_valid,
    output wire        adm_ready,
    input  wire [ 3:0] adm_job,
    // verilator lint_off UNUSEDSIGNAL
    // the queue is known to en_host, which completes the job
    input  wire [ 5:0] adm_queue,
    // verilator lint_on UNUSEDSIGNAL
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

    output reg        mres_valid,
    input  wire       mres_ready,
    output reg  [3:0] mres_job,
    output reg  [7:0] mres_status,
    output reg  [1:0] mres_tier,
    output reg  [2:0] mres_profile,
    output reg  [1:0] mres_unit,
    output reg  [3:0] mres_pool,
    output reg  [4:0] mres_k,
    output reg  [2:0] mres_m,
    output reg        mres_fmt,

    output reg        tcpl_valid,
    input  wire       tcpl_ready,
    output reg  [3:0] tcpl_job,
    output reg  [7:0] tcpl_status,

    output reg         splan_valid,
    input  wire        splan_ready,
    output reg  [ 3:0] splan_job,
    output reg  [31:0] splan_len,
    output reg  [63:0] splan_sgl,
    output reg  [15:0] splan_sglcnt,

    output reg         wplan_valid,
    input  wire        wplan_ready,
    output reg  [ 3:0] wplan_job,
    output reg  [ 4:0] wplan_k,
    output reg  [ 2:0] wplan_m,
    output reg  [ 2:0] wplan_l,
    output reg  [ 2:0] wplan_profile,
    output reg  [ 1:0] wplan_unit,
    output reg  [ 3:0] wplan_pool,
    output reg  [ 1:0] wplan_tier,
    output reg  [ 5:0] wplan_policy,
    output reg  [31:0] wplan_len,
    output reg  [63:0] wplan_ctime,
    output reg  [63:0] wplan_rec,
    output reg         wplan_mig,
    output reg         wplan_fmt,

    input wire [39:0] prof_cfg_k,
    input wire [23:0] prof_cfg_m,
    input wire [23:0] prof_cfg_l,
    input wire [ 7:0] prof_cfg_valid,

    output reg  [ 3:0] pq_pool,
    output reg  [ 4:0] pq_need,
    output wire        pq_lock,
    input  wire        pq_ok,
    input  wire [17:0] pq_avail,
    input  wire        pq_serve,
    input  wire        pq_live,
    output wire        pq_wait,
    input  wire [31:0] pq_bufsize,

    output reg        alloc_start,
    output wire [3:0] alloc_job,
    output wire [2:0] alloc_profile,
    input  wire       alloc_busy,

    output wire [7:0] adm_prof_busy
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer POL_DEPTH = EN_POLICIES * 8;
  localparam integer POL_AW = $clog2(POL_DEPTH);

  // admission states
  localparam [2:0] A_IDLE = 3'd0;
  localparam [2:0] A_EVAL = 3'd1;
  localparam [2:0] A_WAIT = 3'd2;
  localparam [2:0] A_ALLOC = 3'd3;
  localparam [2:0] A_CPL = 3'd4;

  // evaluation steps
  localparam [4:0] S_ROWS = 5'd8;
  localparam [4:0] S_AGE_0 = 5'd0;
  localparam [4:0] S_AGE_1 = 5'd1;
  localparam [4:0] S_AGE_2 = 5'd2;
  localparam [4:0] S_AGE_3 = 5'd3;
  localparam [4:0] S_AGE = 5'd4;
  localparam [4:0] S_CMP = 5'd9;
  localparam [4:0] S_TIER = 5'd10;
  localparam [4:0] S_ENTRY = 5'd11;
  localparam [4:0] S_BLOCKS = 5'd12;
  localparam [4:0] S_WORST = 5'd13;
  localparam [4:0] S_PROFILE = 5'd14;
  localparam [4:0] S_SPLIT = 5'd15;
  localparam [4:0] S_SCALE = 5'd16;
  localparam [4:0] S_LIMIT = 5'd17;
  localparam [4:0] S_COMPARE = 5'd18;
  localparam [4:0] S_DECIDE = 5'd19;

  // policy words
  localparam [3:0] W_TIER0 = 4'd8;
  localparam [3:0] W_TIER3 = 4'd11;
  localparam [3:0] W_REPL = 4'd13;
  localparam [3:0] W_CTRL = 4'd14;
  localparam [3:0] W_NONE = 4'd15;
  localparam [31:0] TIER_MASK = 32'h0000_037F | (32'd1 << EN_TIER_FMT_BIT);
  localparam [31:0] REPL_MASK = 32'h0000_0007;
  localparam [31:0] CTRL_MASK = 32'h0000_0001;
  localparam [1:0] UNIT_BAD = 2'd3;

  integer i;

  reg [2:0] adm_state;
  reg [4:0] ev_step;
  reg arb_last_mig;
  wire put_take = adm_valid && adm_ready;
  wire mig_take = madm_valid && madm_ready;
  wire adm_take = put_take || mig_take;

  // admission fields
  reg [3:0] ad_job;
  reg [31:0] ad_len;
  reg [63:0] ad_ctime;
  reg [5:0] ad_policy;
  reg [63:0] ad_sgl;
  reg [15:0] ad_sglcnt;
  reg [63:0] ad_rec;
  reg [63:0] ad_now;
  reg ad_mig;
  reg [31:0] ad_clen;
  reg [1:0] ad_old_tier;
  reg ad_archive;

  // policy rows
  reg [63:0] ev_thr[0:3];
  reg [9:0] ev_entry[0:3];
  reg [31:0] ev_small;
  reg [2:0] ev_repl;
  reg ev_pol_valid;
  reg pol_rd_s1;
  reg [2:0] pol_row_s1;
  wire [31:0] pol_lo_raw;
  wire [31:0] pol_hi_raw;
  reg [EN_POLICIES*16-1:0] pol_written;
  reg pol_lo_ok_s1;
  reg pol_hi_ok_s1;
  // words never written since reset read as their reset value of zero
  wire [31:0] pol_lo_data = pol_lo_ok_s1 ? pol_lo_raw : 32'd0;
  wire [31:0] pol_hi_data = pol_hi_ok_s1 ? pol_hi_raw : 32'd0;

  // evaluation
  reg [31:0] ev_age_lo;
  reg ev_borrow;
  reg [31:0] ev_age_hi;
  reg [63:0] ev_age;
  reg [3:0] ev_hi_gt;
  reg [3:0] ev_hi_eq;
  reg [3:0] ev_lo_ge;
  reg ev_is_small;
  reg [1:0] ev_tier;
  reg [2:0] ev_profile;
  reg [1:0] ev_unit;
  reg [3:0] ev_pool;
  reg ev_fmt;
  reg ev_hold;
  reg [16:0] ev_blocks;
  reg [33:0] ev_worst;
  reg [4:0] ev_k;
  reg [2:0] ev_m;
  reg [2:0] ev_l;
  reg ev_prof_valid;
  reg [31:0] ev_bufsize;
  reg [31:0] ev_base;
  reg [31:0] ev_rem;
  reg ev_invalid;
  reg [36:0] ev_cap;
  reg [37:0] ev_limit;
  reg ev_too_large;
  reg ev_unchanged;
  reg [1:0] ev_pick;
  wire [3:0] ev_ge = ev_hi_gt | (ev_hi_eq & ev_lo_ge);
  wire [9:0] ev_sel = ev_entry[ev_tier];
  wire [16:0] ev_len_up = {1'b0, ad_len[31:16]} + {16'd0, (ad_len[15:0] != 16'd0)};
  wire [31:0] ev_unit_mask = {18'd0, (ev_unit == EN_UNIT_16K), (ev_unit != EN_UNIT_4K), 12'hFFF};
  wire ev_short = (pq_avail < {13'd0, pq_need});
  wire ev_fail = ev_unchanged || ev_invalid || ev_too_large || !pq_ok || !pq_live || ev_short;
  reg [7:0] ev_status;

  // policy register port
  reg pp_pending;
  reg pp_write;
  reg [5:0] pp_policy;
  reg [3:0] pp_word;
  reg [31:0] pp_wdata;
  reg pp_half_s1;
  wire adm_reading = (adm_state == A_EVAL) && (ev_step < S_ROWS);
  wire pp_unmapped = (pp_word == W_NONE);
  wire               pp_go = pp_pending && (pp_unmapped || (pp_write ? !(adm_take || adm_reading) : !adm_reading));
  wire pp_wr = pp_go && pp_write && !pp_unmapped;
  wire pp_rd = pp_go && !pp_write && !pp_unmapped;
  reg [31:0] pp_mask;
  wire pol_rd_en = adm_reading || pp_rd;
  wire [ POL_AW-1:0] pol_rd_addr = adm_reading ? {ad_policy, ev_step[2:0]} : {pp_policy, pp_word[3:1]};
  wire [POL_AW-1:0] pol_wr_addr = {pp_policy, pp_word[3:1]};
  wire [31:0] pol_wr_data = pp_wdata & pp_mask;

  always @(*) begin
    if ((pp_word >= W_TIER0) && (pp_word <= W_TIER3)) begin
      pp_mask = TIER_MASK;
    end else if (pp_word == W_REPL) begin
      pp_mask = REPL_MASK;
    end else if (pp_word == W_CTRL) begin
      pp_mask = CTRL_MASK;
    end else begin
      pp_mask = 32'hFFFF_FFFF;
    end
  end

  // even words in the low table, odd words in the high table
  en_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(POL_DEPTH)
  ) u_policy_lo (
      .clk    (clk),
      .rd_en  (rst_n && pol_rd_en),
      .rd_addr(pol_rd_addr),
      .rd_data(pol_lo_raw),
      .wr_en  (rst_n && pp_wr && !pp_word[0]),
      .wr_addr(pol_wr_addr),
      .wr_data(pol_wr_data)
  );

  en_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(POL_DEPTH)
  ) u_policy_hi (
      .clk    (clk),
      .rd_en  (rst_n && pol_rd_en),
      .rd_addr(pol_rd_addr),
      .rd_data(pol_hi_raw),
      .wr_en  (rst_n && pp_wr && pp_word[0]),
      .wr_addr(pol_wr_addr),
      .wr_data(pol_wr_data)
  );

  assign polreg_rdata = pp_half_s1 ? pol_hi_data : pol_lo_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pol_written  <= {(EN_POLICIES * 16) {1'b0}};
      pol_lo_ok_s1 <= 1'b0;
      pol_hi_ok_s1 <= 1'b0;
    end else begin
      if (pp_wr) begin
        pol_written[{pp_policy, pp_word}] <= 1'b1;
      end
      if (pol_rd_en) begin
        pol_lo_ok_s1 <= pol_written[{pol_rd_addr, 1'b0}];
        pol_hi_ok_s1 <= pol_written[{pol_rd_addr, 1'b1}];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_pending  <= 1'b0;
      pp_write    <= 1'b0;
      pp_policy   <= 6'd0;
      pp_word     <= 4'd0;
      pp_wdata    <= 32'd0;
      pp_half_s1  <= 1'b0;
      polreg_done <= 1'b0;
      polreg_err  <= 1'b0;
    end else begin
      polreg_done <= pp_go;
      if (pp_go) begin
        polreg_err <= pp_unmapped;
        pp_half_s1 <= pp_word[0] && pp_rd;
      end
      if (polreg_valid) begin
        pp_pending <= 1'b1;
        pp_write   <= polreg_write;
        pp_policy  <= polreg_policy;
        pp_word    <= polreg_offset[5:2];
        pp_wdata   <= polreg_wdata;
      end else if (pp_go) begin
        pp_pending <= 1'b0;
      end
    end
  end

  // first failing check
  always @(*) begin
    if (ev_unchanged) begin
      ev_status = EN_ST_UNCHANGED;
    end else if (ev_invalid) begin
      ev_status = EN_ST_INVALID;
    end else if (ev_too_large) begin
      ev_status = EN_ST_TOO_LARGE;
    end else if (!pq_ok || !pq_live) begin
      ev_status = EN_ST_POOL_ERROR;
    end else if (ev_short) begin
      ev_status = EN_ST_NO_BUFFER;
    end else begin
      ev_status = EN_ST_OK;
    end
  end

  // highest tier whose threshold the age reaches
  always @(*) begin
    ev_pick = 2'd0;
    for (i = 0; i < EN_TIERS; i = i + 1) begin
      if (ev_ge[i]) begin
        ev_pick = i[1:0];
      end
    end
  end

  // admission
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_state <= A_IDLE;
      ev_step <= 5'd0;
      ad_job <= 4'd0;
      ad_len <= 32'd0;
      ad_ctime <= 64'd0;
      ad_policy <= 6'd0;
      ad_sgl <= 64'd0;
      ad_sglcnt <= 16'd0;
      ad_rec <= 64'd0;
      ad_now <= 64'd0;
      pol_rd_s1 <= 1'b0;
      pol_row_s1 <= 3'd0;
      ev_hold <= 1'b0;
      pq_pool <= 4'd0;
      pq_need <= 5'd0;
      alloc_start <= 1'b0;
      tcpl_valid <= 1'b0;
      tcpl_job <= 4'd0;
      tcpl_status <= 8'd0;
      splan_valid <= 1'b0;
      wplan_valid <= 1'b0;
      mres_valid <= 1'b0;
      mres_status <= 8'd0;
      ad_mig <= 1'b0;
      ad_clen <= 32'd0;
      ad_old_tier <= 2'd0;
      ad_archive <= 1'b0;
      arb_last_mig <= 1'b0;
    end else begin
      alloc_start <= 1'b0;
      pol_rd_s1   <= adm_reading;
      pol_row_s1  <= ev_step[2:0];
      if (splan_valid && splan_ready) begin
        splan_valid <= 1'b0;
      end
      if (wplan_valid && wplan_ready) begin
        wplan_valid <= 1'b0;
      end
      if (tcpl_valid && tcpl_ready) begin
        tcpl_valid <= 1'b0;
      end
      if (mres_valid && mres_ready) begin
        mres_valid <= 1'b0;
      end

      case (adm_state)
        A_IDLE: begin
          if (put_take) begin
            ad_job       <= adm_job;
            ad_len       <= adm_len;
            ad_ctime     <= adm_ctime;
            ad_policy    <= adm_policy;
            ad_sgl       <= adm_sgl;
            ad_sglcnt    <= adm_sglcnt;
            ad_rec       <= adm_rec;
            ad_mig       <= 1'b0;
            ad_archive   <= 1'b0;
            arb_last_mig <= 1'b0;
          end else if (mig_take) begin
            ad_job       <= madm_job;
            ad_len       <= madm_len;
            ad_ctime     <= madm_ctime;
            ad_policy    <= madm_policy;
            ad_rec       <= madm_rec;
            ad_clen      <= madm_clen;
            ad_old_tier  <= madm_tier;
            ad_archive   <= madm_fmt;
            ad_mig       <= 1'b1;
            arb_last_mig <= 1'b1;
          end
          if (adm_take) begin
            ad_now    <= now;
            ev_step   <= 5'd0;
            adm_state <= A_EVAL;
          end
        end

        A_EVAL: begin
          ev_step <= ev_step + 5'd1;
          if (ev_step == S_ENTRY) begin
            pq_pool <= ev_sel[3:0];
            ev_hold <= 1'b1;
          end
          if (ev_step == S_SPLIT) begin
            pq_need <= ev_k + {2'd0, ev_m};
          end
          if (ev_step == S_DECIDE) begin
            tcpl_job    <= ad_job;
            tcpl_status <= ev_status;
            mres_status <= ev_status;
            if (ev_fail) begin
              tcpl_valid <= !ad_mig;
              mres_valid <= ad_mig;
              adm_state  <= A_CPL;
            end else if (pq_serve) begin
              alloc_start <= 1'b1;
              splan_valid <= !ad_mig;
              wplan_valid <= 1'b1;
              mres_valid  <= ad_mig;
              adm_state   <= A_ALLOC;
            end else begin
              adm_state <= A_WAIT;
            end
          end
        end

        // the count behind NO_BUFFER cannot fall while the pool stays usable, and the mover frees
        // a set in bounded time. pq_live is the pool state of this cycle, so a pool that fails
        // while pq_serve is in flight is not used.
        A_WAIT: begin
          if (!pq_ok || !pq_live) begin
            tcpl_status <= EN_ST_POOL_ERROR;
            mres_status <= EN_ST_POOL_ERROR;
            tcpl_valid  <= !ad_mig;
            mres_valid  <= ad_mig;
            adm_state   <= A_CPL;
          end else if (pq_serve) begin
            tcpl_status <= EN_ST_OK;
            mres_status <= EN_ST_OK;
            alloc_start <= 1'b1;
            splan_valid <= !ad_mig;
            wplan_valid <= 1'b1;
            mres_valid  <= ad_mig;
            adm_state   <= A_ALLOC;
          end
        end

        A_ALLOC: begin
          if (!alloc_start && !alloc_busy && !(splan_valid && !splan_ready) &&
              !(wplan_valid && !wplan_ready) && !(mres_valid && !mres_ready)) begin
            ev_hold   <= 1'b0;
            adm_state <= A_IDLE;
          end
        end

        default: begin
          if (ad_mig ? mres_ready : tcpl_ready) begin
            ev_hold   <= 1'b0;
            adm_state <= A_IDLE;
          end
        end
      endcase
    end
  end

  // evaluation datapath
  always @(posedge clk) begin
    if (pol_rd_s1) begin
      case (pol_row_s1)
        3'd0, 3'd1, 3'd2, 3'd3: ev_thr[pol_row_s1[1:0]] <= {pol_hi_data, pol_lo_data};
        3'd4: begin
          ev_entry[0] <= {pol_lo_data[EN_TIER_FMT_BIT], pol_lo_data[9:8], pol_lo_data[6:0]};
          ev_entry[1] <= {pol_hi_data[EN_TIER_FMT_BIT], pol_hi_data[9:8], pol_hi_data[6:0]};
        end
        3'd5: begin
          ev_entry[2] <= {pol_lo_data[EN_TIER_FMT_BIT], pol_lo_data[9:8], pol_lo_data[6:0]};
          ev_entry[3] <= {pol_hi_data[EN_TIER_FMT_BIT], pol_hi_data[9:8], pol_hi_data[6:0]};
        end
        3'd6: begin
          ev_small <= pol_lo_data;
          ev_repl  <= pol_hi_data[2:0];
        end
        default: ev_pol_valid <= pol_lo_data[0];
      endcase
    end

    // age in 16-bit parts, with the borrow passed from step to step
    if (adm_state == A_EVAL) begin
      case (ev_step)
        S_AGE_0: {ev_borrow, ev_age_lo[15:0]} <= {1'b0, ad_now[15:0]} - {1'b0, ad_ctime[15:0]};
        S_AGE_1:
        {ev_borrow, ev_age_lo[31:16]} <= {1'b0, ad_now[31:16]} - {1'b0, ad_ctime[31:16]} -
            {16'd0, ev_borrow};
        S_AGE_2:
        {ev_borrow, ev_age_hi[15:0]} <= {1'b0, ad_now[47:32]} - {1'b0, ad_ctime[47:32]} -
            {16'd0, ev_borrow};
        S_AGE_3:
        {ev_borrow, ev_age_hi[31:16]} <= {1'b0, ad_now[63:48]} - {1'b0, ad_ctime[63:48]} -
            {16'd0, ev_borrow};
        default: ;
      endcase
    end

    // a ctime later than the clock leaves a borrow and counts as age zero
    if ((adm_state == A_EVAL) && (ev_step == S_AGE)) begin
      ev_age <= ev_borrow ? 64'd0 : {ev_age_hi, ev_age_lo};
    end

    if ((adm_state == A_EVAL) && (ev_step == S_CMP)) begin
      for (i = 0; i < EN_TIERS; i = i + 1) begin
        ev_hi_gt[i] <= ev_age[63:32] > ev_thr[i][63:32];
        ev_hi_eq[i] <= ev_age[63:32] == ev_thr[i][63:32];
        ev_lo_ge[i] <= ev_age[31:0] >= ev_thr[i][31:0];
      end
      ev_is_small <= ad_len < ev_small;
    end

    if ((adm_state == A_EVAL) && (ev_step == S_TIER)) begin
      ev_tier <= ev_pick;
      ev_unchanged <= ad_mig && (ev_pick == ad_old_tier);
    end

    if ((adm_state == A_EVAL) && (ev_step == S_ENTRY)) begin
      ev_pool    <= ev_sel[3:0];
      ev_profile <= ev_is_small ? ev_repl : ev_sel[6:4];
      ev_unit    <= ev_sel[8:7];
      ev_fmt     <= ev_sel[9];
    end

    if ((adm_state == A_EVAL) && (ev_step == S_BLOCKS)) begin
      ev_blocks <= ev_len_up;
    end

    // a MIGRATE is sized by its stored clen, except one of the archive format, which decoding
    // can lengthen up to the worst case of a PUT
    if ((adm_state == A_EVAL) && (ev_step == S_WORST)) begin
      ev_worst <= ad_mig && !ad_archive ? {2'd0, ad_clen} : {2'd0, ad_len} + {14'd0, ev_blocks, 3'd0};
    end

    // prof_busy has covered this profile for two cycles before k, m and l are sampled
    if ((adm_state == A_EVAL) && (ev_step == S_PROFILE)) begin
      ev_k          <= prof_cfg_k[ev_profile*5+:5];
      ev_m          <= prof_cfg_m[ev_profile*3+:3];
      ev_l          <= prof_cfg_l[ev_profile*3+:3];
      ev_prof_valid <= prof_cfg_valid[ev_profile];
      ev_bufsize    <= pq_bufsize;
    end

    if ((adm_state == A_EVAL) && (ev_step == S_SPLIT)) begin
      ev_base <= ev_bufsize & ~ev_unit_mask;
      ev_rem <= ev_bufsize & ev_unit_mask & 32'hFFFF_FFC0;
      ev_invalid <= !ev_pol_valid || (ev_unit == UNIT_BAD) || !ev_prof_valid || (ev_is_small && (ev_k != 5'd1));
    end

    if ((adm_state == A_EVAL) && (ev_step == S_SCALE)) begin
      ev_cap <= {5'd0, ev_base} * {32'd0, ev_k};
    end

    if ((adm_state == A_EVAL) && (ev_step == S_LIMIT)) begin
      ev_limit <= {1'b0, ev_cap} + {6'd0, ev_rem};
    end

    if ((adm_state == A_EVAL) && (ev_step == S_COMPARE)) begin
      ev_too_large <= {4'd0, ev_worst} > ev_limit;
    end
  end

  // plans, loaded before they are offered
  always @(posedge clk) begin
    if ((adm_state == A_EVAL) && (ev_step == S_DECIDE)) begin
      splan_job     <= ad_job;
      splan_len     <= ad_len;
      splan_sgl     <= ad_sgl;
      splan_sglcnt  <= ad_sglcnt;
      wplan_job     <= ad_job;
      wplan_k       <= ev_k;
      wplan_m       <= ev_m;
      wplan_l       <= ev_l;
      wplan_profile <= ev_profile;
      wplan_unit    <= ev_unit;
      wplan_pool    <= ev_pool;
      wplan_tier    <= ev_tier;
      wplan_policy  <= ad_policy;
      wplan_len     <= ad_len;
      wplan_ctime   <= ad_ctime;
      wplan_rec     <= ad_rec;
      wplan_mig     <= ad_mig;
      wplan_fmt     <= ev_fmt;
      mres_job      <= ad_job;
      mres_tier     <= ev_tier;
      mres_profile  <= ev_profile;
      mres_unit     <= ev_unit;
      mres_pool     <= ev_pool;
      mres_k        <= ev_k;
      mres_m        <= ev_m;
      mres_fmt      <= ev_fmt;
    end
  end

  // when both requests wait, the kind not served last goes first
  assign adm_ready     = (adm_state == A_IDLE) && !(madm_valid && !arb_last_mig);
  assign madm_ready    = (adm_state == A_IDLE) && !(adm_valid && arb_last_mig);
  assign pq_lock       = (adm_state != A_IDLE);
  assign pq_wait       = (adm_state == A_WAIT);
  assign alloc_job     = ad_job;
  assign alloc_profile = ev_profile;
  assign adm_prof_busy = ev_hold ? (8'd1 << ev_profile) : 8'd0;

endmodule
