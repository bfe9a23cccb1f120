module en_tier_pool #(
    parameter integer POOLS       = 16,
    parameter integer STORE_DEPTH = 384,
    parameter integer PREFETCH    = 64,
    parameter integer SETS        = 16,
    parameter integer SLOTS       = 20,
    parameter integer CMDS        = 8,
    parameter integer BEATS       = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire        preg_valid,
    input  wire        preg_write,
    input  wire [ 3:0] preg_pool,
    input  wire [ 5:0] preg_offset,
    input  wire [31:0] preg_wdata,
    output wire        preg_done,
    output wire [31:0] preg_rdata,
    output wire        preg_err,

    input  wire [ 3:0] pq_pool,
    input  wire [ 4:0] pq_need,
    input  wire        pq_lock,
    output reg         pq_ok,
    output reg  [17:0] pq_avail,
    output reg         pq_serve,
    output wire        pq_live,
    input  wire        pq_wait,
    output reg  [31:0] pq_bufsize,

    input  wire       alloc_start,
    input  wire [3:0] alloc_job,
    input  wire [2:0] alloc_profile,
    output wire       alloc_busy,

    output wire        whdl_valid,
    input  wire        whdl_ready,
    output wire [63:0] whdl_handle,
    output wire        whdl_last,

    input  wire       jrel_valid,
    input  wire [3:0] jrel_job,
    input  wire       jrel_abort,
    output reg  [7:0] pool_prof_busy,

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

  localparam integer PIDX_W = $clog2(POOLS);
  localparam integer ADDR_W = $clog2(POOLS * STORE_DEPTH);
  localparam integer CNT_W = $clog2(STORE_DEPTH + 1);
  localparam integer SUM_W = ((CNT_W > 5) ? CNT_W : 5) + 1;
  localparam integer SET_W = $clog2(SETS);
  localparam integer RET_DEPTH = SETS * SLOTS;
  localparam integer RET_AW = $clog2(RET_DEPTH);
  localparam integer OWN_W = 10;
  localparam integer RING_W = 16;
  localparam integer AVAIL_W = 18;
  localparam integer HDL_W = 64;
  localparam integer WHDL_DEPTH = 4;
  localparam [3:0] WHDL_LIMIT = WHDL_DEPTH[3:0];
  localparam [RET_AW-1:0] SLOTS_V = SLOTS[RET_AW-1:0];
  localparam [4:0] SLOT_LAST = SLOTS[4:0] - 5'd1;
  localparam [5:0] SLOT_WRAP = SLOTS[5:0];

  integer idx;

  // per-pool views
  wire [POOLS*32-1:0] pool_ring_lo_all;
  wire [POOLS*32-1:0] pool_ring_hi_all;
  wire [POOLS*RING_W-1:0] pool_prod_all;
  wire [POOLS*RING_W-1:0] pool_next_all;
  wire [POOLS*RING_W-1:0] pool_mask_all;
  wire [POOLS*32-1:0] pool_bufsize_all;
  wire [POOLS-1:0] pool_enable_all;
  wire [POOLS-1:0] pool_failed_all;
  wire [POOLS*ADDR_W-1:0] pool_head_all;
  wire [POOLS*ADDR_W-1:0] pool_tail_all;
  wire [POOLS*CNT_W-1:0] pool_stored_all;
  wire [POOLS*CNT_W-1:0] pool_fill_all;
  wire [POOLS*OWN_W-1:0] pool_ret_all;
  wire [POOLS-1:0] pool_room_all;

  // refill
  wire rf_reserve;
  wire [PIDX_W-1:0] rf_pool;
  wire [3:0] rf_entries;
  wire rf_idle;
  wire bt_arrive;
  wire [PIDX_W-1:0] bt_pool;
  wire [3:0] bt_entries;
  wire bw_write;
  wire bw_drop;
  wire [HDL_W-1:0] bw_handle;
  wire [PIDX_W-1:0] tag_pool;
  wire [3:0] tag_entries;
  // verilator lint_off UNUSEDSIGNAL
  // the fifo level is checked by the bound checker
  wire whdl_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  // store ports
  reg mv_wr_valid;
  reg [PIDX_W-1:0] mv_wr_pool;
  wire [HDL_W-1:0] ret_rd_data;
  wire sw_valid = mv_wr_valid || bw_write;
  wire [PIDX_W-1:0] sw_pool = mv_wr_valid ? mv_wr_pool : tag_pool;
  wire [HDL_W-1:0] sw_data = mv_wr_valid ? ret_rd_data : bw_handle;
  wire [ADDR_W-1:0] sw_addr = pool_tail_all[sw_pool*ADDR_W+:ADDR_W];
  wire [HDL_W-1:0] store_rd_data;

  // jobs and sets
  reg [EN_JOBS-1:0] job_live;
  reg [SET_W-1:0] job_set[0:EN_JOBS-1];
  reg [PIDX_W-1:0] job_pool[0:EN_JOBS-1];
  reg [4:0] job_count[0:EN_JOBS-1];
  reg [2:0] job_profile[0:EN_JOBS-1];
  reg [PIDX_W-1:0] set_pool[0:SETS-1];
  reg [4:0] set_lo[0:SETS-1];
  reg [4:0] set_wait[0:SETS-1];
  reg [4:0] set_live[0:SETS-1];
  reg [4:0] set_lo_next[0:SETS-1];
  reg [4:0] set_wait_next[0:SETS-1];
  reg [4:0] set_live_next[0:SETS-1];
  reg free_any;
  reg [SET_W-1:0] free_set;
  reg take_any;
  reg [SET_W-1:0] take_set;
  reg al_active;
  reg [3:0] al_job;
  reg jh_valid;
  reg [3:0] jh_job;
  reg jh_abort;
  wire jr_defer = jrel_valid && al_active && (jrel_job == al_job);
  wire jr_held = jh_valid && !jrel_valid && !(al_active && (jh_job == al_job));
  wire jr_valid = (jrel_valid && !jr_defer) || jr_held;
  wire [3:0] jr_job = jr_held ? jh_job : jrel_job;
  wire jr_abort = jr_held ? jh_abort : jrel_abort;
  wire jr_live = jr_valid && job_live[jr_job];
  wire [SET_W-1:0] jr_set = job_set[jr_job];
  wire [PIDX_W-1:0] jr_pool = job_pool[jr_job];
  wire [4:0] jr_count = job_count[jr_job];

  // allocation
  reg [PIDX_W-1:0] al_pool;
  reg [RET_AW-1:0] al_base;
  reg [4:0] al_count;
  reg [4:0] al_issued;
  reg [4:0] al_direct;
  reg [4:0] al_slot;
  reg ar_valid_s1;
  reg ar_direct_s1;
  reg [4:0] ar_slot_s1;
  reg ar_last_s1;
  reg ar_valid_s2;
  reg ar_direct_s2;
  reg [4:0] ar_slot_s2;
  reg ar_last_s2;
  reg [HDL_W-1:0] ar_handle_s2;
  wire [$clog2(WHDL_DEPTH+1)-1:0] whdl_count;
  wire                     ar_valid = al_active && (al_issued != al_count) &&
                                      (({1'b0, whdl_count} + {3'b0, ar_valid_s1} + {3'b0, ar_valid_s2}) <
                                       WHDL_LIMIT);
  wire ar_direct = al_issued < al_direct;
  wire ar_store = ar_valid && !ar_direct;
  wire ar_return = ar_valid && ar_direct;
  wire [ADDR_W-1:0] ar_head = pool_head_all[al_pool*ADDR_W+:ADDR_W];
  wire [PIDX_W-1:0] pq_index = pq_pool[PIDX_W-1:0];

  // set taken by an allocation, decided with pq_serve and used a cycle later
  reg pq_take;
  reg [SET_W-1:0] pq_take_set;
  reg al_take;
  reg [SET_W-1:0] al_take_set;
  wire [SET_W-1:0] al_pick = al_take ? al_take_set : free_set;
  wire [4:0] al_pick_wait = set_wait[al_pick];
  wire [4:0] al_pick_direct = (al_pick_wait < pq_need) ? al_pick_wait : pq_need;
  wire [5:0] al_pick_sum = {1'b0, set_lo[al_pick]} + {1'b0, al_pick_wait - al_pick_direct};
  wire [4:0] al_pick_slot = (al_pick_sum >= SLOT_WRAP) ? al_pick_sum[4:0] - SLOTS[4:0] :
                            al_pick_sum[4:0];

  // mover
  // the mover yields the return store read port to an allocation
  reg mv_active;
  reg [SET_W-1:0] mv_set;
  reg [PIDX_W-1:0] mv_pool;
  reg [RET_AW-1:0] mv_base;
  reg mv_pick_any;
  reg [SET_W-1:0] mv_pick;
  wire [4:0] mv_slot = set_lo[mv_set];
  wire mv_issue = mv_active && pool_room_all[mv_pool] && (set_wait[mv_set] != 5'd0) &&
                  !al_active && !alloc_start;
  wire mv_done = mv_issue && (set_wait[mv_set] == 5'd1);

  // pool registers, store ring pointers and counts
  en_tier_pool_regs #(
      .POOLS      (POOLS),
      .STORE_DEPTH(STORE_DEPTH)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .preg_valid      (preg_valid),
      .preg_write      (preg_write),
      .preg_pool       (preg_pool),
      .preg_offset     (preg_offset),
      .preg_wdata      (preg_wdata),
      .preg_done       (preg_done),
      .preg_rdata      (preg_rdata),
      .preg_err        (preg_err),
      .pq_lock         (pq_lock),
      .pq_wait         (pq_wait),
      .pq_index        (pq_index),
      .rf_idle         (rf_idle),
      .rf_reserve      (rf_reserve),
      .rf_pool         (rf_pool),
      .rf_entries      (rf_entries),
      .bt_arrive       (bt_arrive),
      .bt_pool         (bt_pool),
      .bt_entries      (bt_entries),
      .sw_valid        (sw_valid),
      .sw_pool         (sw_pool),
      .ar_store        (ar_store),
      .ar_return       (ar_return),
      .al_pool         (al_pool),
      .mv_issue        (mv_issue),
      .mv_pool         (mv_pool),
      .bw_drop         (bw_drop),
      .tag_pool        (tag_pool),
      .tag_entries     (tag_entries),
      .alloc_start     (alloc_start),
      .pq_need         (pq_need),
      .jr_live         (jr_live),
      .jr_pool         (jr_pool),
      .jr_abort        (jr_abort),
      .jr_count        (jr_count),
      .pool_ring_lo_all(pool_ring_lo_all),
      .pool_ring_hi_all(pool_ring_hi_all),
      .pool_prod_all   (pool_prod_all),
      .pool_next_all   (pool_next_all),
      .pool_mask_all   (pool_mask_all),
      .pool_bufsize_all(pool_bufsize_all),
      .pool_enable_all (pool_enable_all),
      .pool_failed_all (pool_failed_all),
      .pool_head_all   (pool_head_all),
      .pool_tail_all   (pool_tail_all),
      .pool_stored_all (pool_stored_all),
      .pool_fill_all   (pool_fill_all),
      .pool_ret_all    (pool_ret_all),
      .pool_room_all   (pool_room_all)
  );

  // admission view, two cycles after pq_pool
  reg [ CNT_W-1:0] pq_fill_s1;
  reg [ OWN_W-1:0] pq_ret_s1;
  reg [ CNT_W-1:0] pq_stored_s1;
  reg [RING_W-1:0] pq_ring_s1;
  reg              pq_ok_s1;
  reg              pq_mapped_s1;
  reg              pq_free_s1;
  reg              pq_take_s1;
  reg [ SET_W-1:0] pq_take_set_s1;
  reg [       4:0] pq_take_wait_s1;
  wire [SUM_W-1:0] pq_stored_w = {{(SUM_W - CNT_W) {1'b0}}, pq_stored_s1};
  wire [SUM_W-1:0] pq_take_wait_w = {{(SUM_W - 5) {1'b0}}, pq_take_wait_s1};
  wire [SUM_W-1:0] pq_need_w = {{(SUM_W - 5) {1'b0}}, pq_need};

  assign pq_live = pool_enable_all[pq_index] && !pool_failed_all[pq_index];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pq_fill_s1      <= {CNT_W{1'b0}};
      pq_ret_s1       <= {OWN_W{1'b0}};
      pq_stored_s1    <= {CNT_W{1'b0}};
      pq_ring_s1      <= {RING_W{1'b0}};
      pq_ok_s1        <= 1'b0;
      pq_mapped_s1    <= 1'b0;
      pq_free_s1      <= 1'b0;
      pq_take_s1      <= 1'b0;
      pq_take_set_s1  <= {SET_W{1'b0}};
      pq_take_wait_s1 <= 5'd0;
      pq_ok           <= 1'b0;
      pq_avail        <= {AVAIL_W{1'b0}};
      pq_serve        <= 1'b0;
      pq_take         <= 1'b0;
      pq_take_set     <= {SET_W{1'b0}};
      al_take         <= 1'b0;
      al_take_set     <= {SET_W{1'b0}};
      pq_bufsize      <= 32'd0;
    end else begin
      pq_fill_s1 <= pool_fill_all[pq_index*CNT_W+:CNT_W];
      pq_ret_s1 <= pool_ret_all[pq_index*OWN_W+:OWN_W];
      pq_stored_s1 <= pool_stored_all[pq_index*CNT_W+:CNT_W];
      pq_ring_s1   <= (pool_prod_all[pq_index*RING_W+:RING_W] - pool_next_all[pq_index*RING_W+:RING_W]) &
                      pool_mask_all[pq_index*RING_W+:RING_W];
      pq_ok_s1 <= pool_enable_all[pq_index] && !pool_failed_all[pq_index];
      pq_mapped_s1 <= ({28'd0, pq_pool} < POOLS);
      pq_ok <= pq_ok_s1 && pq_mapped_s1;
      pq_avail     <= {{(AVAIL_W-CNT_W){1'b0}}, pq_fill_s1} + {{(AVAIL_W-OWN_W){1'b0}}, pq_ret_s1} +
                      {{(AVAIL_W-RING_W){1'b0}}, pq_ring_s1};
      pq_free_s1 <= free_any;
      pq_take_s1 <= take_any;
      pq_take_set_s1 <= take_set;
      pq_take_wait_s1 <= set_wait[take_set];
      pq_serve     <= (pq_free_s1 ? (pq_stored_w >= pq_need_w) :
                       (pq_take_s1 && (pq_stored_w + pq_take_wait_w >= pq_need_w))) &&
                      !alloc_start && !al_active;
      pq_take <= !pq_free_s1;
      pq_take_set <= pq_take_set_s1;
      al_take <= pq_take;
      al_take_set <= pq_take_set;
      pq_bufsize <= pool_bufsize_all[pq_index*32+:32];
    end
  end

  en_tier_refill #(
      .POOLS      (POOLS),
      .STORE_DEPTH(STORE_DEPTH),
      .PREFETCH   (PREFETCH),
      .CMDS       (CMDS),
      .BEATS      (BEATS)
  ) u_refill (
      .clk             (clk),
      .rst_n           (rst_n),
      .pool_ring_lo_all(pool_ring_lo_all),
      .pool_ring_hi_all(pool_ring_hi_all),
      .pool_prod_all   (pool_prod_all),
      .pool_next_all   (pool_next_all),
      .pool_mask_all   (pool_mask_all),
      .pool_enable_all (pool_enable_all),
      .pool_failed_all (pool_failed_all),
      .pool_fill_all   (pool_fill_all),
      .pool_ret_all    (pool_ret_all),
      .rf_reserve      (rf_reserve),
      .rf_pool         (rf_pool),
      .rf_entries      (rf_entries),
      .rf_idle         (rf_idle),
      .bt_arrive       (bt_arrive),
      .bt_pool         (bt_pool),
      .bt_entries      (bt_entries),
      .store_busy      (mv_wr_valid),
      .bw_write        (bw_write),
      .bw_drop         (bw_drop),
      .bw_handle       (bw_handle),
      .tag_pool        (tag_pool),
      .tag_entries     (tag_entries),
      .rd_cmd_valid    (rd_cmd_valid),
      .rd_cmd_ready    (rd_cmd_ready),
      .rd_cmd_addr     (rd_cmd_addr),
      .rd_cmd_len      (rd_cmd_len),
      .rd_cmd_job      (rd_cmd_job),
      .rd_cmd_tagged   (rd_cmd_tagged),
      .rd_cmd_eop      (rd_cmd_eop),
      .rd_dat_valid    (rd_dat_valid),
      .rd_dat_data     (rd_dat_data),
      .rd_dat_bytes    (rd_dat_bytes),
      .rd_dat_eop      (rd_dat_eop),
      .rd_dat_err      (rd_dat_err),
      .rd_credit       (rd_credit)
  );

  // pool windows side by side, addressed by the window pointers themselves
  en_ram_1r1w #(
      .WIDTH(HDL_W),
      .DEPTH(POOLS * STORE_DEPTH),
      .HOLD (0)
  ) u_store (
      .clk    (clk),
      .rd_en  (rst_n && ar_store),
      .rd_addr(ar_head),
      .rd_data(store_rd_data),
      .wr_en  (rst_n && sw_valid),
      .wr_addr(sw_addr),
      .wr_data(sw_data)
  );

  // free sets, sets to take over and mover choice
  always @(*) begin
    free_any    = 1'b0;
    free_set    = {SET_W{1'b0}};
    take_any    = 1'b0;
    take_set    = {SET_W{1'b0}};
    mv_pick_any = 1'b0;
    mv_pick     = {SET_W{1'b0}};
    for (idx = SETS - 1; idx >= 0; idx = idx - 1) begin
      if ((set_wait[idx] == 5'd0) && (set_live[idx] == 5'd0)) begin
        free_any = 1'b1;
        free_set = idx[SET_W-1:0];
      end
      if ((set_wait[idx] != 5'd0) && (set_live[idx] == 5'd0) && (set_pool[idx] == pq_index)) begin
        take_any = 1'b1;
        take_set = idx[SET_W-1:0];
      end
      if ((set_wait[idx] != 5'd0) && pool_room_all[set_pool[idx]]) begin
        mv_pick_any = 1'b1;
        mv_pick     = idx[SET_W-1:0];
      end
    end
  end

  // set counts after this cycle
  always @(*) begin
    for (idx = 0; idx < SETS; idx = idx + 1) begin
      set_lo_next[idx]   = set_lo[idx];
      set_wait_next[idx] = set_wait[idx];
      set_live_next[idx] = set_live[idx];
      if (mv_issue && (mv_set == idx[SET_W-1:0])) begin
        set_lo_next[idx]   = (set_lo[idx] == SLOT_LAST) ? 5'd0 : set_lo[idx] + 5'd1;
        set_wait_next[idx] = set_wait[idx] - 5'd1;
      end
      if (jr_live && (jr_set == idx[SET_W-1:0])) begin
        if (jr_abort) begin
          set_wait_next[idx] = set_wait_next[idx] + set_live[idx];
        end
        set_live_next[idx] = 5'd0;
      end
      if (alloc_start && (al_pick == idx[SET_W-1:0])) begin
        set_wait_next[idx] = set_wait[idx] - al_pick_direct;
        set_live_next[idx] = pq_need;
      end
    end
  end

  // jobs, sets, allocation and mover
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_live     <= {EN_JOBS{1'b0}};
      jh_valid     <= 1'b0;
      jh_job       <= 4'd0;
      jh_abort     <= 1'b0;
      al_active    <= 1'b0;
      al_job       <= 4'd0;
      al_pool      <= {PIDX_W{1'b0}};
      al_base      <= {RET_AW{1'b0}};
      al_count     <= 5'd0;
      al_issued    <= 5'd0;
      al_direct    <= 5'd0;
      al_slot      <= 5'd0;
      ar_valid_s1  <= 1'b0;
      ar_direct_s1 <= 1'b0;
      ar_slot_s1   <= 5'd0;
      ar_last_s1   <= 1'b0;
      ar_valid_s2  <= 1'b0;
      ar_direct_s2 <= 1'b0;
      ar_slot_s2   <= 5'd0;
      ar_last_s2   <= 1'b0;
      mv_active    <= 1'b0;
      mv_set       <= {SET_W{1'b0}};
      mv_pool      <= {PIDX_W{1'b0}};
      mv_base      <= {RET_AW{1'b0}};
      mv_wr_valid  <= 1'b0;
      mv_wr_pool   <= {PIDX_W{1'b0}};
      for (idx = 0; idx < SETS; idx = idx + 1) begin
        set_pool[idx] <= {PIDX_W{1'b0}};
        set_lo[idx]   <= 5'd0;
        set_wait[idx] <= 5'd0;
        set_live[idx] <= 5'd0;
      end
      for (idx = 0; idx < EN_JOBS; idx = idx + 1) begin
        job_set[idx]     <= {SET_W{1'b0}};
        job_pool[idx]    <= {PIDX_W{1'b0}};
        job_count[idx]   <= 5'd0;
        job_profile[idx] <= 3'd0;
      end
    end else begin
      // release or return, held back while the job's handles are still being read
      if (jr_defer) begin
        jh_valid <= 1'b1;
        jh_job   <= jrel_job;
        jh_abort <= jrel_abort;
      end else if (jr_held) begin
        jh_valid <= 1'b0;
      end
      if (jr_live) begin
        job_live[jr_job] <= 1'b0;
      end
      for (idx = 0; idx < SETS; idx = idx + 1) begin
        set_lo[idx]   <= set_lo_next[idx];
        set_wait[idx] <= set_wait_next[idx];
        set_live[idx] <= set_live_next[idx];
      end

      // allocation start, from a free set or over the waiting handles of a set of the pool
      if (alloc_start) begin
        job_live[alloc_job]    <= 1'b1;
        job_set[alloc_job]     <= al_pick;
        job_pool[alloc_job]    <= pq_index;
        job_count[alloc_job]   <= pq_need;
        job_profile[alloc_job] <= alloc_profile;
        set_pool[al_pick]      <= pq_index;
        al_active              <= 1'b1;
        al_job                 <= alloc_job;
        al_pool                <= pq_index;
        al_base                <= {{(RET_AW - SET_W) {1'b0}}, al_pick} * SLOTS_V;
        al_count               <= pq_need;
        al_issued              <= 5'd0;
        al_direct              <= al_pick_direct;
        al_slot                <= al_pick_slot;
      end else if (al_active && (al_issued == al_count) && !ar_valid_s1 && !ar_valid_s2) begin
        al_active <= 1'b0;
      end
      if (ar_valid) begin
        al_issued <= al_issued + 5'd1;
        al_slot   <= (al_slot == SLOT_LAST) ? 5'd0 : al_slot + 5'd1;
      end
      ar_valid_s1  <= ar_valid;
      ar_direct_s1 <= ar_direct;
      ar_slot_s1   <= al_slot;
      ar_last_s1   <= (al_issued + 5'd1 == al_count);
      ar_valid_s2  <= ar_valid_s1;
      ar_direct_s2 <= ar_direct_s1;
      ar_slot_s2   <= ar_slot_s1;
      ar_last_s2   <= ar_last_s1;

      // mover
      mv_wr_valid  <= mv_issue;
      mv_wr_pool   <= mv_pool;
      if (mv_done || (mv_active && !mv_issue)) begin
        mv_active <= 1'b0;
      end else if (!mv_active && mv_pick_any && !al_active && !alloc_start) begin
        mv_active <= 1'b1;
        mv_set    <= mv_pick;
        mv_pool   <= set_pool[mv_pick];
        mv_base   <= {{(RET_AW-SET_W){1'b0}}, mv_pick} * SLOTS_V;
      end
    end
  end

  assign alloc_busy = al_active;

  // returned handles, one set of SLOTS per job in flight or waiting return
  // the reset level gates both enables, because a reset that starts low has no edge to clear
  // the allocation state before the first clock, and its address can then pass the depth
  wire [RET_AW-1:0] ret_take_addr = al_base + {{(RET_AW - 5) {1'b0}}, al_slot};
  wire [RET_AW-1:0] ret_move_addr = mv_base + {{(RET_AW - 5) {1'b0}}, mv_slot};

  en_ram_1r1w #(
      .WIDTH(HDL_W),
      .DEPTH(RET_DEPTH),
      .HOLD (0)
  ) u_return (
      .clk    (clk),
      .rd_en  (rst_n && (mv_issue || ar_return)),
      .rd_addr(ar_return ? ret_take_addr : ret_move_addr),
      .rd_data(ret_rd_data),
      .wr_en  (rst_n && ar_valid_s2 && !ar_direct_s2),
      .wr_addr(al_base + {{(RET_AW - 5) {1'b0}}, ar_slot_s2}),
      .wr_data(ar_handle_s2)
  );

  // the read of the store, a wide row select, ends in a register before it goes on
  always @(posedge clk) begin
    if (ar_valid_s1) begin
      ar_handle_s2 <= ar_direct_s1 ? ret_rd_data : store_rd_data;
    end
  end

  en_fifo #(
      .WIDTH(HDL_W + 1),
      .DEPTH(WHDL_DEPTH)
  ) u_whdl (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_valid_s2),
      .in_ready (whdl_in_ready),
      .in_data  ({ar_last_s2, ar_handle_s2}),
      .out_valid(whdl_valid),
      .out_ready(whdl_ready),
      .out_data ({whdl_last, whdl_handle}),
      .count    (whdl_count)
  );

  // profiles of jobs that hold buffers
  always @(*) begin
    pool_prof_busy = 8'd0;
    for (idx = 0; idx < EN_JOBS; idx = idx + 1) begin
      if (job_live[idx]) begin
        pool_prof_busy[job_profile[idx]] = 1'b1;
      end
    end
  end

endmodule
