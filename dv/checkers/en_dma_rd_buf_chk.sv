module en_dma_rd_buf_chk #(
    parameter int CLIENTS = 7,
    parameter int SLOTS   = 64,
    parameter int SLOT_W  = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic [  SLOTS-1:0] slot_busy,
    input logic               slot_take,
    input logic               slot_ready,
    input logic [ SLOT_W-1:0] slot_id,
    input logic               release_slot,
    input logic [ SLOT_W-1:0] pick_slot,
    input logic [CLIENTS-1:0] queue_push,
    input logic [CLIENTS-1:0] queue_room,
    input logic [CLIENTS-1:0] drain_req,
    input logic [CLIENTS-1:0] drain_grant,
    input logic [CLIENTS-1:0] drain_final,
    input logic               w_valid,
    input logic [        1:0] w_bank,
    input logic               drain,
    input logic [        1:0] pick_bank
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int held;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= 0;
    else held <= held + $countones(queue_push) - $countones(drain_grant & drain_final);
  end

  // a slot is taken only while free, and freed only while taken
  a_take_free :
  assert property (slot_take |-> slot_ready && !slot_busy[slot_id])
  else $error("en_dma_rd_buf: slot %0d taken while busy", slot_id);

  a_release_busy :
  assert property (release_slot |-> slot_busy[pick_slot])
  else $error("en_dma_rd_buf: slot %0d freed while free", pick_slot);

  // every busy slot has exactly one burst in a drain queue
  a_slots_held :
  assert property ($countones(slot_busy) == held && held <= SLOTS)
  else $error("en_dma_rd_buf: %0d slots busy for %0d queued bursts", $countones(slot_busy), held);

  a_push_one :
  assert property ($onehot0(
      queue_push
  ) && (queue_push & ~queue_room) == '0 && (|queue_push == slot_take))
  else $error("en_dma_rd_buf: burst pushed without room or slot");

  // a landing beat and a drained beat never share a bank
  a_bank_free :
  assert property (w_valid && drain |-> w_bank != pick_bank)
  else $error("en_dma_rd_buf: read and write of bank %0d in one cycle", w_bank);

  a_grant :
  assert property ((drain_grant & ~drain_req) == '0 && $onehot0(drain_grant))
  else $error("en_dma_rd_buf: grant %b for requests %b", drain_grant, drain_req);

endmodule

bind en_dma_rd_buf en_dma_rd_buf_chk #(
    .CLIENTS(CLIENTS),
    .SLOTS  (SLOTS),
    .SLOT_W (SLOT_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_busy   (slot_busy),
    .slot_take   (slot_take),
    .slot_ready  (slot_ready),
    .slot_id     (slot_id),
    .release_slot(release_slot),
    .pick_slot   (pick_slot),
    .queue_push  (queue_push),
    .queue_room  (queue_room),
    .drain_req   (drain_req),
    .drain_grant (drain_grant),
    .drain_final (drain_final),
    .w_valid     (w_valid),
    .w_bank      (w_bank),
    .drain       (drain),
    .pick_bank   (pick_bank)
);
