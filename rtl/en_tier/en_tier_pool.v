module en_tier_pool #(
    parameter integer POOLS       = 16,
    parameter integer STORE_DEPTH = 64,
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
    // verilator lint_off UNUSEDSIGNAL
    // registers are word aligned
    input  wire [ 5:0] preg_offset,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [31:0] preg_wdata,
    output reg         preg_done,
    output reg  [31:0] preg_rdata,
    output reg         preg_err,

    input  wire [ 3:0] pq_pool,
    input  wire [ 4:0] pq_need,
    input  wire        pq_lock,
    output reg         pq_ok,
    output reg  [17:0] pq_avail,
    output reg         pq_serve,
    output reg         pq_stuck,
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
  localparam integer STORE_AW = $clog2(STORE_DEPTH);
  localparam integer CNT_W = 8;
  localparam integer SET_W = $clog2(SETS);
  localparam integer RET_DEPTH = SETS * SLOTS;
  localparam integer RET_AW = $clog2(RET_DEPTH);
  localparam integer OWN_W = 10;
  localparam integer RING_W = 16;
  localparam integer AVAIL_W = 18;
  localparam integer HDL_W = 64;
  localparam integer WHDL_DEPTH = 4;
  localparam [3:0] WHDL_LIMIT = WHDL_DEPTH[3:0];
  localparam [CNT_W-1:0] STORE_FULL = STORE_DEPTH[CNT_W-1:0];
  localparam [RET_AW-1:0] SLOTS_V = SLOTS[RET_AW-1:0];
  localparam [4:0] SLOT_LAST = SLOTS[4:0] - 5'd1;
  localparam [5:0] SLOT_WRAP = SLOTS[5:0];

  // pool page offsets
  localparam [5:0] OFF_RING_LO = 6'h00;
  localparam [5:0] OFF_RING_HI = 6'h04;
  localparam [5:0] OFF_SIZE = 6'h08;
  localparam [5:0] OFF_PROD = 6'h0C;
  localparam [5:0] OFF_CONS = 6'h10;
  localparam [5:0] OFF_BUFSIZE = 6'h14;
  localparam [5:0] OFF_STATUS = 6'h18;
  localparam [5:0] OFF_CTRL = 6'h1C;
  localparam [4:0] SIZE_MIN = 5'd3;
  localparam [4:0] SIZE_MAX = 5'd16;

  genvar gi;
  integer idx;

  // per-pool views
  wire [POOLS*32-1:0] pool_ring_lo_all;
  wire [POOLS*32-1:0] pool_ring_hi_all;
  wire [POOLS*5-1:0] pool_size_all;
  wire [POOLS*RING_W-1:0] pool_prod_all;
  wire [POOLS*RING_W-1:0] pool_cons_all;
  wire [POOLS*RING_W-1:0] pool_mask_all;
  wire [POOLS*32-1:0] pool_bufsize_all;
  wire [POOLS-1:0] pool_enable_all;
  wire [POOLS-1:0] pool_failed_all;
  wire [POOLS*STORE_AW-1:0] pool_head_all;
  wire [POOLS*STORE_AW-1:0] pool_tail_all;
  wire [POOLS*CNT_W-1:0] pool_stored_all;
  wire [POOLS*CNT_W-1:0] pool_fill_all;
  wire [POOLS*OWN_W-1:0] pool_ret_all;
  wire [POOLS*OWN_W-1:0] pool_held_all;
  wire [POOLS-1:0] pool_room_all;

  // register access
  reg pr_pending;
  reg pr_write;
  reg [3:0] pr_pool;
  reg [5:0] pr_offset;
  reg [31:0] pr_wdata;
  wire [PIDX_W-1:0] pr_index = pr_pool[PIDX_W-1:0];
  wire pr_mapped = ({28'd0, pr_pool} < POOLS);
  wire pr_enable = pool_enable_all[pr_index];
  wire [4:0] pr_size = pool_size_all[pr_index*5+:5];
  wire [RING_W-1:0] pr_mask = pool_mask_all[pr_index*RING_W+:RING_W];
  wire pr_size_ok = (pr_wdata[4:0] >= SIZE_MIN) && (pr_wdata[4:0] <= SIZE_MAX);
  wire                     pr_prod_ok = (pr_wdata[31:RING_W] == 16'd0) &&
                                        ((pr_wdata[RING_W-1:0] & ~pr_mask) == {RING_W{1'b0}});
  wire pr_locked;
  wire pr_clear_waits;
  wire pr_go = pr_pending && !pr_locked;
  reg pr_fault;
  reg [31:0] pr_value;

  // refill
  wire rf_reserve;
  wire [PIDX_W-1:0] rf_pool;
  wire [3:0] rf_entries;
  wire rf_idle;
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
  wire [STORE_AW-1:0] sw_tail = pool_tail_all[sw_pool*STORE_AW+:STORE_AW];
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
  reg live_any;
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
  wire [$clog2(WHDL_DEPTH+1)-1:0] whdl_count;
  wire                     ar_valid = al_active && (al_issued != al_count) &&
                                      (({1'b0, whdl_count} + {3'b0, ar_valid_s1}) < WHDL_LIMIT);
  wire ar_direct = al_issued < al_direct;
  wire ar_store = ar_valid && !ar_direct;
  wire ar_return = ar_valid && ar_direct;
  wire [HDL_W-1:0] ar_handle_s1 = ar_direct_s1 ? ret_rd_data : store_rd_data;
  wire [STORE_AW-1:0] ar_head = pool_head_all[al_pool*STORE_AW+:STORE_AW];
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

  // pools
  generate
    for (gi = 0; gi < POOLS; gi = gi + 1) begin : g_pool
      reg [31:0] ring_lo;
      reg [31:0] ring_hi;
      reg [4:0] size;
      reg [RING_W-1:0] prod;
      reg [RING_W-1:0] cons;
      reg [31:0] bufsize;
      reg enable;
      reg failed;
      reg [STORE_AW-1:0] head;
      reg [STORE_AW-1:0] tail;
      reg [CNT_W-1:0] stored;
      reg [CNT_W-1:0] fill;
      reg [OWN_W-1:0] ret;
      reg [OWN_W-1:0] held;
      wire [RING_W-1:0] mask = ({RING_W{1'b1}} >> (5'd16 - size));
      wire hit_reg = pr_go && pr_write && !pr_fault && (pr_index == gi);
      wire hit_clear = hit_reg && (pr_offset == OFF_CTRL) && pr_wdata[1];
      wire hit_reserve = rf_reserve && (rf_pool == gi);
      wire hit_write = sw_valid && (sw_pool == gi);
      wire hit_alloc = ar_store && (al_pool == gi);
      wire hit_direct = ar_return && (al_pool == gi);
      wire hit_move = mv_issue && (mv_pool == gi);
      wire hit_drop = bw_drop && (tag_pool == gi);
      wire hit_start = alloc_start && (pq_index == gi);
      wire hit_release = jr_live && (jr_pool == gi);
      wire hit_return = hit_release && jr_abort;
      wire [     CNT_W-1:0] fill_add = fill + (hit_reserve ? {{(CNT_W-4){1'b0}}, rf_entries} : {CNT_W{1'b0}})
                                       + {{(CNT_W-1){1'b0}}, hit_move};
      wire [     CNT_W-1:0] fill_sub = (hit_drop ? {{(CNT_W-4){1'b0}}, tag_entries} : {CNT_W{1'b0}})
                                       + (hit_clear ? stored : {CNT_W{1'b0}})
                                       + {{(CNT_W-1){1'b0}}, hit_alloc};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_lo <= 32'd0;
          ring_hi <= 32'd0;
          size    <= 5'd0;
          prod    <= {RING_W{1'b0}};
          cons    <= {RING_W{1'b0}};
          bufsize <= 32'd0;
          enable  <= 1'b0;
          failed  <= 1'b0;
          head    <= {STORE_AW{1'b0}};
          tail    <= {STORE_AW{1'b0}};
          stored  <= {CNT_W{1'b0}};
          fill    <= {CNT_W{1'b0}};
          ret     <= {OWN_W{1'b0}};
          held    <= {OWN_W{1'b0}};
        end else begin
          // software fields
          if (hit_reg) begin
            case (pr_offset)
              OFF_RING_LO: ring_lo <= pr_wdata;
              OFF_RING_HI: ring_hi <= pr_wdata;
              OFF_BUFSIZE: bufsize <= pr_wdata;
              OFF_CTRL:    enable <= pr_wdata[0];
              default:     ;
            endcase
          end
          if (hit_reg && (pr_offset == OFF_SIZE)) begin
            size <= pr_wdata[4:0];
            prod <= {RING_W{1'b0}};
            cons <= {RING_W{1'b0}};
          end else begin
            if (hit_reg && (pr_offset == OFF_PROD)) begin
              prod <= pr_wdata[RING_W-1:0];
            end
            if (hit_reserve) begin
              cons <= (cons + {{(RING_W - 4) {1'b0}}, rf_entries}) & mask;
            end
          end

          // store ring
          if (hit_clear) begin
            head   <= tail;
            stored <= {{(CNT_W - 1) {1'b0}}, hit_write};
          end else begin
            head <= head + {{(STORE_AW - 1) {1'b0}}, hit_alloc};
            stored <= stored + {{(CNT_W-1){1'b0}}, hit_write} - {{(CNT_W-1){1'b0}}, hit_alloc};
          end
          tail <= tail + {{(STORE_AW - 1) {1'b0}}, hit_write};
          fill <= fill_add - fill_sub;
          failed <= hit_drop || (failed && !hit_clear);

          // ownership counts
          ret <= ret + (hit_return ? {{(OWN_W-5){1'b0}}, jr_count} : {OWN_W{1'b0}})
                 - {{(OWN_W-1){1'b0}}, hit_move || hit_direct};
          held <= held + (hit_start ? {{(OWN_W-5){1'b0}}, pq_need} : {OWN_W{1'b0}})
                  - (hit_release ? {{(OWN_W-5){1'b0}}, jr_count} : {OWN_W{1'b0}});
        end
      end

      assign pool_ring_lo_all[gi*32+:32]          = ring_lo;
      assign pool_ring_hi_all[gi*32+:32]          = ring_hi;
      assign pool_size_all[gi*5+:5]               = size;
      assign pool_prod_all[gi*RING_W+:RING_W]     = prod;
      assign pool_cons_all[gi*RING_W+:RING_W]     = cons;
      assign pool_mask_all[gi*RING_W+:RING_W]     = mask;
      assign pool_bufsize_all[gi*32+:32]          = bufsize;
      assign pool_enable_all[gi]                  = enable;
      assign pool_failed_all[gi]                  = failed;
      assign pool_head_all[gi*STORE_AW+:STORE_AW] = head;
      assign pool_tail_all[gi*STORE_AW+:STORE_AW] = tail;
      assign pool_stored_all[gi*CNT_W+:CNT_W]     = stored;
      assign pool_fill_all[gi*CNT_W+:CNT_W]       = fill;
      assign pool_ret_all[gi*OWN_W+:OWN_W]        = ret;
      assign pool_held_all[gi*OWN_W+:OWN_W]       = held;
      assign pool_room_all[gi]                    = (fill != STORE_FULL);
    end
  endgenerate

  // register access
  // a control write to the pool under admission waits, and so does every write while the refill
  // holds a pool between its check and its reservation. A clear would break the count that a
  // waiting admission relies on and the wait has no bound, so that clear is refused instead.
  wire pr_adm_pool = pq_lock && (pr_offset == OFF_CTRL) && (pr_index == pq_index);
  assign pr_clear_waits = pr_adm_pool && pq_wait && pr_wdata[1];
  assign pr_locked = pr_write && (!rf_idle || (pr_adm_pool && !pq_wait));

  always @(*) begin
    pr_fault = !pr_mapped;
    if (pr_write) begin
      case (pr_offset)
        OFF_RING_LO, OFF_RING_HI: pr_fault = pr_fault || pr_enable;
        OFF_SIZE:                 pr_fault = pr_fault || pr_enable || !pr_size_ok;
        OFF_PROD:                 pr_fault = pr_fault || !pr_prod_ok;
        OFF_CTRL:                 pr_fault = pr_fault || pr_clear_waits;
        OFF_BUFSIZE:              ;
        default:                  pr_fault = 1'b1;
      endcase
    end else begin
      case (pr_offset)
        OFF_RING_LO, OFF_RING_HI, OFF_SIZE, OFF_PROD, OFF_CONS, OFF_BUFSIZE, OFF_STATUS, OFF_CTRL: ;
        default: pr_fault = 1'b1;
      endcase
    end
  end

  wire [OWN_W-1:0] pr_held = pool_held_all[pr_index*OWN_W+:OWN_W];
  wire [      6:0] pr_held_sat = (pr_held > 10'd127) ? 7'd127 : pr_held[6:0];
  wire [      6:0] pr_stored = pool_stored_all[pr_index*CNT_W+:7];

  always @(*) begin
    case (pr_offset)
      OFF_RING_LO: pr_value = pool_ring_lo_all[pr_index*32+:32];
      OFF_RING_HI: pr_value = pool_ring_hi_all[pr_index*32+:32];
      OFF_SIZE:    pr_value = {27'd0, pr_size};
      OFF_PROD:    pr_value = {16'd0, pool_prod_all[pr_index*RING_W+:RING_W]};
      OFF_CONS:    pr_value = {16'd0, pool_cons_all[pr_index*RING_W+:RING_W]};
      OFF_BUFSIZE: pr_value = pool_bufsize_all[pr_index*32+:32];
      OFF_STATUS:  pr_value = {9'd0, pr_held_sat, 1'b0, pr_stored, 7'd0, pool_failed_all[pr_index]};
      OFF_CTRL:    pr_value = {31'd0, pr_enable};
      default:     pr_value = 32'd0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_pending <= 1'b0;
      pr_write   <= 1'b0;
      pr_pool    <= 4'd0;
      pr_offset  <= 6'd0;
      pr_wdata   <= 32'd0;
      preg_done  <= 1'b0;
      preg_rdata <= 32'd0;
      preg_err   <= 1'b0;
    end else begin
      preg_done <= pr_go;
      if (pr_go) begin
        preg_rdata <= (pr_write || pr_fault) ? 32'd0 : pr_value;
        preg_err   <= pr_fault;
      end
      if (preg_valid) begin
        pr_pending <= 1'b1;
        pr_write   <= preg_write;
        pr_pool    <= preg_pool;
        pr_offset  <= {preg_offset[5:2], 2'b00};
        pr_wdata   <= preg_wdata;
      end else if (pr_go) begin
        pr_pending <= 1'b0;
      end
    end
  end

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
  reg [ CNT_W-1:0] pq_take_wait_s1;
  reg              pq_busy_s1;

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
      pq_take_wait_s1 <= {CNT_W{1'b0}};
      pq_busy_s1      <= 1'b0;
      pq_ok           <= 1'b0;
      pq_avail        <= {AVAIL_W{1'b0}};
      pq_serve        <= 1'b0;
      pq_stuck        <= 1'b0;
      pq_take         <= 1'b0;
      pq_take_set     <= {SET_W{1'b0}};
      al_take         <= 1'b0;
      al_take_set     <= {SET_W{1'b0}};
      pq_bufsize      <= 32'd0;
    end else begin
      pq_fill_s1 <= pool_fill_all[pq_index*CNT_W+:CNT_W];
      pq_ret_s1 <= pool_ret_all[pq_index*OWN_W+:OWN_W];
      pq_stored_s1 <= pool_stored_all[pq_index*CNT_W+:CNT_W];
      pq_ring_s1   <= (pool_prod_all[pq_index*RING_W+:RING_W] - pool_cons_all[pq_index*RING_W+:RING_W]) &
                      pool_mask_all[pq_index*RING_W+:RING_W];
      pq_ok_s1 <= pool_enable_all[pq_index] && !pool_failed_all[pq_index];
      pq_mapped_s1 <= ({28'd0, pq_pool} < POOLS);
      pq_ok <= pq_ok_s1 && pq_mapped_s1;
      pq_avail     <= {{(AVAIL_W-CNT_W){1'b0}}, pq_fill_s1} + {{(AVAIL_W-OWN_W){1'b0}}, pq_ret_s1} +
                      {{(AVAIL_W-RING_W){1'b0}}, pq_ring_s1};
      pq_free_s1 <= free_any;
      pq_take_s1 <= take_any;
      pq_take_set_s1 <= take_set;
      pq_take_wait_s1 <= {{(CNT_W - 5) {1'b0}}, set_wait[take_set]};
      pq_busy_s1 <= live_any || mv_active || mv_pick_any;
      pq_serve     <= (pq_free_s1 ? (pq_stored_s1 >= {{(CNT_W-5){1'b0}}, pq_need}) :
                       (pq_take_s1 && (pq_stored_s1 + pq_take_wait_s1 >= {{(CNT_W-5){1'b0}}, pq_need}))) &&
                      !alloc_start && !al_active;
      pq_stuck <= !pq_free_s1 && !pq_take_s1 && !pq_busy_s1;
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
      .CMDS       (CMDS),
      .BEATS      (BEATS)
  ) u_refill (
      .clk             (clk),
      .rst_n           (rst_n),
      .pool_ring_lo_all(pool_ring_lo_all),
      .pool_ring_hi_all(pool_ring_hi_all),
      .pool_prod_all   (pool_prod_all),
      .pool_cons_all   (pool_cons_all),
      .pool_mask_all   (pool_mask_all),
      .pool_enable_all (pool_enable_all),
      .pool_failed_all (pool_failed_all),
      .pool_fill_all   (pool_fill_all),
      .pool_ret_all    (pool_ret_all),
      .rf_reserve      (rf_reserve),
      .rf_pool         (rf_pool),
      .rf_entries      (rf_entries),
      .rf_idle         (rf_idle),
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


  en_ram_1r1w #(
      .WIDTH(HDL_W),
      .DEPTH(POOLS * STORE_DEPTH),
      .HOLD (0)
  ) u_store (
      .clk    (clk),
      .rd_en  (rst_n && ar_store),
      .rd_addr({al_pool, ar_head}),
      .rd_data(store_rd_data),
      .wr_en  (rst_n && sw_valid),
      .wr_addr({sw_pool, sw_tail}),
      .wr_data(sw_data)
  );

  // free sets, sets to take over and mover choice
  always @(*) begin
    free_any    = 1'b0;
    free_set    = {SET_W{1'b0}};
    take_any    = 1'b0;
    take_set    = {SET_W{1'b0}};
    live_any    = 1'b0;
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
      if (set_live[idx] != 5'd0) begin
        live_any = 1'b1;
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
      end else if (al_active && (al_issued == al_count) && !ar_valid_s1) begin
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
      .wr_en  (rst_n && ar_valid_s1 && !ar_direct_s1),
      .wr_addr(al_base + {{(RET_AW - 5) {1'b0}}, ar_slot_s1}),
      .wr_data(store_rd_data)
  );

  en_fifo #(
      .WIDTH(HDL_W + 1),
      .DEPTH(WHDL_DEPTH)
  ) u_whdl (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_valid_s1),
      .in_ready (whdl_in_ready),
      .in_data  ({ar_last_s1, ar_handle_s1}),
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
