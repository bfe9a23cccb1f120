module en_hfd_sym_chk #(
    parameter int COUNT_W = 15
) (
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic [COUNT_W-1:0] start_count,
    input logic               flush,
    input logic               busy,
    input logic [        3:0] rej,
    input logic               sin_valid,
    input logic               sin_ready,
    input logic [       31:0] sin_data,
    input logic [        2:0] sin_bytes,
    input logic               sin_last,
    input logic               out_valid,
    input logic               out_ready,
    input logic [        7:0] out_sym,
    input logic               fire,
    input logic               finish,
    input logic               sym_open,
    input logic               sym_flushed,
    input logic [        6:0] sym_avail,
    input logic [        2:0] sym_credit,
    input logic               sym_valid_s2,
    input logic               fifo_in_ready
);

  `include "en_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  a_out_hold :
  assert property (out_valid && !out_ready && !flush |=> out_valid && $stable(out_sym));
  a_sin_hold :
  assert property (sin_valid && !sin_ready |=> sin_valid && $stable(
      {sin_data, sin_bytes, sin_last}
  ));
  a_sin_bytes :
  assert property (sin_valid |-> sin_bytes >= 3'd1 && sin_bytes <= 3'd4 && (sin_last || sin_bytes == 3'd4));

  // block sequence
  a_start_idle :
  assert property (start |-> !busy);
  a_sin_open :
  assert property (sin_ready |-> busy && sym_open);
  a_out_busy :
  assert property (out_valid |-> busy);
  a_rej_kind :
  assert property (!busy |-> rej inside {EN_HFD_REJ_NONE, EN_HFD_REJ_SHORT, EN_HFD_REJ_LEFTOVER});

  // ring and credits
  a_avail_range :
  assert property (sym_avail <= 7'd64);
  a_credit_range :
  assert property (sym_credit <= 3'd4);
  // the credits keep the output fifo from overflowing
  a_fifo_room :
  assert property (sym_valid_s2 |-> fifo_in_ready);
  a_quiet_after_flush :
  assert property (sym_flushed |-> !out_valid && !fire);

  // exactly the stream's count of symbols, unless flushed
  logic [  COUNT_W:0] fired;
  logic [COUNT_W-1:0] count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired <= '0;
      count <= '0;
    end else if (start) begin
      fired <= '0;
      count <= start_count;
    end else if (fire) begin
      fired <= fired + 1'b1;
    end
  end

  a_fire_count :
  assert property (fire |-> fired < count);
  a_finish_count :
  assert property (finish && !sym_flushed |-> fired == count);

endmodule

bind en_hfd_sym en_hfd_sym_chk #(.COUNT_W(COUNT_W)) u_en_hfd_sym_chk (.*);
