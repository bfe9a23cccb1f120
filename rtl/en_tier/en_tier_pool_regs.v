module en_tier_pool_regs #(
    parameter integer POOLS       = 16,
    parameter integer STORE_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // register access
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

    // locks from the admission and the refill
    input wire                     pq_lock,
    input wire                     pq_wait,
    input wire [$clog2(POOLS)-1:0] pq_index,
    input wire                     rf_idle,

    // counted events
    input wire                     rf_reserve,
    input wire [$clog2(POOLS)-1:0] rf_pool,
    input wire [              3:0] rf_entries,
    input wire                     bt_arrive,
    input wire [$clog2(POOLS)-1:0] bt_pool,
    input wire [              3:0] bt_entries,
    input wire                     sw_valid,
    input wire [$clog2(POOLS)-1:0] sw_pool,
    input wire                     ar_store,
    input wire                     ar_return,
    input wire [$clog2(POOLS)-1:0] al_pool,
    input wire                     mv_issue,
    input wire [$clog2(POOLS)-1:0] mv_pool,
    input wire                     bw_drop,
    input wire [$clog2(POOLS)-1:0] tag_pool,
    input wire [              3:0] tag_entries,
    input wire                     alloc_start,
    input wire [              4:0] pq_need,
    input wire                     jr_live,
    input wire [$clog2(POOLS)-1:0] jr_pool,
    input wire                     jr_abort,
    input wire [              4:0] jr_count,

    // per-pool state, pool 0 in the low bits
    output wire [                 POOLS*32-1:0] pool_ring_lo_all,
    output wire [                 POOLS*32-1:0] pool_ring_hi_all,
    output wire [                 POOLS*16-1:0] pool_prod_all,
    output wire [                 POOLS*16-1:0] pool_next_all,
    output wire [                 POOLS*16-1:0] pool_mask_all,
    output wire [                 POOLS*32-1:0] pool_bufsize_all,
    output wire [                    POOLS-1:0] pool_enable_all,
    output wire [                    POOLS-1:0] pool_failed_all,
    output wire [  POOLS*$clog2(POOLS*STORE_DEPTH)-1:0] pool_head_all,
    output wire [  POOLS*$clog2(POOLS*STORE_DEPTH)-1:0] pool_tail_all,
    output wire [    POOLS*$clog2(STORE_DEPTH+1)-1:0] pool_stored_all,
    output wire [    POOLS*$clog2(STORE_DEPTH+1)-1:0] pool_fill_all,
    output wire [                 POOLS*10-1:0] pool_ret_all,
    output wire [                    POOLS-1:0] pool_room_all
);

  localparam integer PIDX_W = $clog2(POOLS);
  localparam integer ADDR_W = $clog2(POOLS * STORE_DEPTH);
  localparam integer CNT_W = $clog2(STORE_DEPTH + 1);
  localparam integer OWN_W = 10;
  localparam integer RING_W = 16;
  localparam integer READS_W = 4;
  localparam [CNT_W-1:0] STORE_FULL = STORE_DEPTH[CNT_W-1:0];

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

  wire [POOLS*5-1:0] pool_size_all;
  wire [POOLS*RING_W-1:0] pool_cons_all;
  wire [POOLS-1:0] pool_reading_all;
  wire [POOLS*OWN_W-1:0] pool_held_all;

  // register access
  reg pr_pending;
  reg pr_write;
  reg [3:0] pr_pool;
  reg [5:0] pr_offset;
  reg [31:0] pr_wdata;
  wire [PIDX_W-1:0] pr_index = pr_pool[PIDX_W-1:0];
  wire pr_mapped = ({28'd0, pr_pool} < POOLS);
  wire pr_enable = pool_enable_all[pr_index];
  wire pr_reading = pool_reading_all[pr_index];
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

  // pools
  generate
    for (gi = 0; gi < POOLS; gi = gi + 1) begin : g_pool
      // window of this pool in the store, held as store addresses
      localparam integer FIRST = gi * STORE_DEPTH;
      localparam integer LAST = FIRST + STORE_DEPTH - 1;
      localparam [ADDR_W-1:0] WINDOW_BASE = FIRST[ADDR_W-1:0];
      localparam [ADDR_W-1:0] WINDOW_LAST = LAST[ADDR_W-1:0];

      reg [31:0] ring_lo;
      reg [31:0] ring_hi;
      reg [4:0] size;
      reg [RING_W-1:0] prod;
      reg [RING_W-1:0] cons;
      reg [RING_W-1:0] next;
      reg [READS_W-1:0] reads;
      reg [31:0] bufsize;
      reg enable;
      reg failed;
      reg [ADDR_W-1:0] head;
      reg [ADDR_W-1:0] tail;
      reg [CNT_W-1:0] stored;
      reg [CNT_W-1:0] fill;
      reg [OWN_W-1:0] ret;
      reg [OWN_W-1:0] held;
      wire [RING_W-1:0] mask = ({RING_W{1'b1}} >> (5'd16 - size));
      wire hit_reg = pr_go && pr_write && !pr_fault && (pr_index == gi);
      wire hit_clear = hit_reg && (pr_offset == OFF_CTRL) && pr_wdata[1];
      wire hit_reserve = rf_reserve && (rf_pool == gi);
      wire hit_arrive = bt_arrive && (bt_pool == gi);
      wire hit_write = sw_valid && (sw_pool == gi);
      wire hit_alloc = ar_store && (al_pool == gi);
      wire hit_direct = ar_return && (al_pool == gi);
      wire hit_move = mv_issue && (mv_pool == gi);
      wire hit_drop = bw_drop && (tag_pool == gi);
      wire hit_start = alloc_start && (pq_index == gi);
      wire hit_release = jr_live && (jr_pool == gi);
      wire hit_return = hit_release && jr_abort;
      wire [ADDR_W-1:0] head_next = (head == WINDOW_LAST) ? WINDOW_BASE : head + 1'b1;
      wire [ADDR_W-1:0] tail_next = (tail == WINDOW_LAST) ? WINDOW_BASE : tail + 1'b1;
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
          next    <= {RING_W{1'b0}};
          reads   <= {READS_W{1'b0}};
          bufsize <= 32'd0;
          enable  <= 1'b0;
          failed  <= 1'b0;
          head    <= WINDOW_BASE;
          tail    <= WINDOW_BASE;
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
          // a size write is refused while reads are in flight, so no beat can follow it
          if (hit_reg && (pr_offset == OFF_SIZE)) begin
            size <= pr_wdata[4:0];
            prod <= {RING_W{1'b0}};
            cons <= {RING_W{1'b0}};
            next <= {RING_W{1'b0}};
          end else begin
            if (hit_reg && (pr_offset == OFF_PROD)) begin
              prod <= pr_wdata[RING_W-1:0];
            end
            if (hit_reserve) begin
              next <= (next + {{(RING_W - 4) {1'b0}}, rf_entries}) & mask;
            end
            if (hit_arrive) begin
              cons <= (cons + {{(RING_W - 4) {1'b0}}, bt_entries}) & mask;
            end
          end
          reads <= reads + {{(READS_W - 1) {1'b0}}, hit_reserve} - {{(READS_W - 1) {1'b0}}, hit_arrive};

          // store window
          if (hit_clear) begin
            head   <= tail;
            stored <= {{(CNT_W - 1) {1'b0}}, hit_write};
          end else begin
            if (hit_alloc) begin
              head <= head_next;
            end
            stored <= stored + {{(CNT_W-1){1'b0}}, hit_write} - {{(CNT_W-1){1'b0}}, hit_alloc};
          end
          if (hit_write) begin
            tail <= tail_next;
          end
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
      assign pool_next_all[gi*RING_W+:RING_W]     = next;
      assign pool_reading_all[gi]                 = (reads != {READS_W{1'b0}});
      assign pool_mask_all[gi*RING_W+:RING_W]     = mask;
      assign pool_bufsize_all[gi*32+:32]          = bufsize;
      assign pool_enable_all[gi]                  = enable;
      assign pool_failed_all[gi]                  = failed;
      assign pool_head_all[gi*ADDR_W+:ADDR_W]     = head;
      assign pool_tail_all[gi*ADDR_W+:ADDR_W]     = tail;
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
        OFF_RING_LO, OFF_RING_HI: pr_fault = pr_fault || pr_enable || pr_reading;
        OFF_SIZE:                 pr_fault = pr_fault || pr_enable || pr_reading || !pr_size_ok;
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
  wire [OWN_W-1:0] pr_stored = {{(OWN_W - CNT_W) {1'b0}}, pool_stored_all[pr_index*CNT_W+:CNT_W]};
  wire [      6:0] pr_stored_sat = (pr_stored > 10'd127) ? 7'd127 : pr_stored[6:0];

  always @(*) begin
    case (pr_offset)
      OFF_RING_LO: pr_value = pool_ring_lo_all[pr_index*32+:32];
      OFF_RING_HI: pr_value = pool_ring_hi_all[pr_index*32+:32];
      OFF_SIZE:    pr_value = {27'd0, pr_size};
      OFF_PROD:    pr_value = {16'd0, pool_prod_all[pr_index*RING_W+:RING_W]};
      OFF_CONS:    pr_value = {16'd0, pool_cons_all[pr_index*RING_W+:RING_W]};
      OFF_BUFSIZE: pr_value = pool_bufsize_all[pr_index*32+:32];
      OFF_STATUS:  pr_value = {9'd0, pr_held_sat, 1'b0, pr_stored_sat, 7'd0, pool_failed_all[pr_index]};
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

endmodule
