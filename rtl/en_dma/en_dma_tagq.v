module en_dma_tagq #(
    parameter integer TAGS   = 64,
    parameter integer IDS    = 16,
    parameter integer DATA_W = 32
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      push_valid,
    input  wire [   $clog2(IDS)-1:0] push_id,
    input  wire [        DATA_W-1:0] push_data,
    output reg                       push_ready,
    input  wire [   $clog2(IDS)-1:0] look_id,
    output wire                      look_valid,
    output wire [        DATA_W-1:0] look_data,
    input  wire                      pop_valid,
    output wire [           IDS-1:0] id_empty,
    output reg  [$clog2(TAGS+1)-1:0] tag_count
);

  localparam integer TAG_W = $clog2(TAGS);

  reg  [DATA_W-1:0] tag_data                                 [0:TAGS-1];
  reg  [ TAG_W-1:0] tag_next                                 [0:TAGS-1];
  reg  [  TAGS-1:0] tag_busy;
  reg  [ TAG_W-1:0] tag_free;
  reg  [ TAG_W-1:0] list_head                                [ 0:IDS-1];
  reg  [ TAG_W-1:0] list_tail                                [ 0:IDS-1];
  reg  [   IDS-1:0] list_full;

  wire [ TAG_W-1:0] look_tag = list_head[look_id];
  wire              do_push = push_valid && push_ready;
  wire              do_pop = pop_valid && list_full[look_id];

  assign look_valid = list_full[look_id];
  assign look_data  = tag_data[look_tag];
  assign id_empty   = ~list_full;

  // free tag for the next cycle, searched without this cycle's pop to keep the lookup off the
  // priority encoder, so a retired tag is offered again one cycle later. Both outcomes of the
  // push are searched ahead, so the push only selects one of them.
  reg     [ TAGS-1:0] busy_next;
  reg     [ TAGS-1:0] busy_taken;
  reg     [TAG_W-1:0] free_stay;
  reg     [TAG_W-1:0] free_taken;
  reg                 any_stay;
  reg                 any_taken;
  integer             t;
  always @* begin
    busy_taken = tag_busy;
    busy_taken[tag_free] = 1'b1;
    busy_next = do_push ? busy_taken : tag_busy;
    if (do_pop) busy_next[look_tag] = 1'b0;
    free_stay  = {TAG_W{1'b0}};
    free_taken = {TAG_W{1'b0}};
    any_stay   = 1'b0;
    any_taken  = 1'b0;
    for (t = TAGS - 1; t >= 0; t = t - 1) begin
      if (!tag_busy[t]) begin
        free_stay = t[TAG_W-1:0];
        any_stay  = 1'b1;
      end
      if (!busy_taken[t]) begin
        free_taken = t[TAG_W-1:0];
        any_taken  = 1'b1;
      end
    end
  end
  wire [TAG_W-1:0] free_next = do_push ? free_taken : free_stay;
  wire             free_any = do_push ? any_taken : any_stay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy   <= {TAGS{1'b0}};
      tag_free   <= {TAG_W{1'b0}};
      push_ready <= 1'b0;
      tag_count  <= {($clog2(TAGS + 1)) {1'b0}};
    end else begin
      tag_busy <= busy_next;
      tag_free <= free_next;
      push_ready <= free_any;
      tag_count <= tag_count + {{($clog2(
          TAGS + 1
      ) - 1) {1'b0}}, do_push} - {{($clog2(
          TAGS + 1
      ) - 1) {1'b0}}, do_pop};
    end
  end

  // per-id linked lists
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_full <= {IDS{1'b0}};
      for (i = 0; i < IDS; i = i + 1) begin
        list_head[i] <= {TAG_W{1'b0}};
        list_tail[i] <= {TAG_W{1'b0}};
      end
    end else begin
      if (do_pop) begin
        if (list_head[look_id] == list_tail[look_id]) begin
          list_full[look_id] <= 1'b0;
        end else begin
          list_head[look_id] <= tag_next[look_tag];
        end
      end

      if (do_push) begin
        list_tail[push_id] <= tag_free;
        list_full[push_id] <= 1'b1;
        if (!list_full[push_id] ||
            (do_pop && (look_id == push_id) && (list_head[push_id] == list_tail[push_id]))) begin
          list_head[push_id] <= tag_free;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (do_push) begin
      tag_data[tag_free] <= push_data;
    end

    // link behind the tail only when the list has one, as a stale tail may name a live tag
    if (do_push && list_full[push_id]) begin
      tag_next[list_tail[push_id]] <= tag_free;
    end
  end

endmodule
