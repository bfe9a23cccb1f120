module en_dma_tagq_chk #(
    parameter int TAGS   = 64,
    parameter int IDS    = 16,
    parameter int DATA_W = 32
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      push_valid,
    input logic [   $clog2(IDS)-1:0] push_id,
    input logic [        DATA_W-1:0] push_data,
    input logic                      push_ready,
    input logic [   $clog2(IDS)-1:0] look_id,
    input logic                      look_valid,
    input logic [        DATA_W-1:0] look_data,
    input logic                      pop_valid,
    input logic [           IDS-1:0] id_empty,
    input logic [$clog2(TAGS+1)-1:0] tag_count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // reference queues per id
  logic [DATA_W-1:0] queue       [IDS][$];
  logic [DATA_W-1:0] head;
  logic              head_valid;
  logic [   IDS-1:0] model_empty;
  int                total;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) queue[i].delete();
    end else begin
      if (pop_valid && queue[look_id].size() != 0) void'(queue[look_id].pop_front());
      if (push_valid && push_ready) queue[push_id].push_back(push_data);
    end
  end

  always_comb begin
    head_valid = queue[look_id].size() != 0;
    head = head_valid ? queue[look_id][0] : '0;
    total = 0;
    for (int i = 0; i < IDS; i++) begin
      model_empty[i] = queue[i].size() == 0;
      total += queue[i].size();
    end
  end

  // each id returns its bursts in the order they were pushed
  a_order :
  assert property (pop_valid |-> look_valid && head_valid && look_data == head);
  a_empty :
  assert property (id_empty == model_empty);
  a_count :
  assert property (tag_count == total && tag_count <= TAGS);
  a_push :
  assert property (push_valid |-> push_ready);

  // no push is taken while the queue is in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_ready : assert (!push_ready);
    end
  end

endmodule

bind en_dma_tagq en_dma_tagq_chk #(
    .TAGS  (TAGS),
    .IDS   (IDS),
    .DATA_W(DATA_W)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_id   (push_id),
    .push_data (push_data),
    .push_ready(push_ready),
    .look_id   (look_id),
    .look_valid(look_valid),
    .look_data (look_data),
    .pop_valid (pop_valid),
    .id_empty  (id_empty),
    .tag_count (tag_count)
);
