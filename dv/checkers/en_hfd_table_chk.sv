module en_hfd_table_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       ld_valid,
    input logic       ld_ready,
    input logic       ld_last,
    input logic       chk_valid,
    input logic [3:0] chk_rej,
    input logic       head_ready,
    input logic       head_release,
    input logic [2:0] table_word,
    input logic [1:0] table_full,
    input logic [1:0] table_built,
    input logic       table_head_bank,
    input logic       load_done
);

  `include "en_defs.vh"

  localparam int CHECK_CYCLES = 259;
  localparam int BUILD_CYCLES = 527;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_ld_hold :
  assert property (ld_valid && !ld_ready |=> ld_valid && $stable(ld_last));
  a_ld_last :
  assert property (ld_valid && ld_ready |-> ld_last == (table_word == 3'd7));
  a_chk_kind :
  assert property (chk_valid |-> chk_rej inside {EN_HFD_REJ_NONE, EN_HFD_REJ_LENGTHS,
                                                 EN_HFD_REJ_OVERSUB, EN_HFD_REJ_INCOMPLETE});
  a_release_full :
  assert property (head_release |-> table_full[table_head_bank] && head_ready);
  a_built_full :
  assert property ((table_built & ~table_full) == 2'b00);

  // one check per load, and the table built within its budget
  a_chk_after_load :
  assert property (load_done |-> ##CHECK_CYCLES chk_valid);
  a_built_in_time :
  assert property (load_done |-> ##[1:BUILD_CYCLES] (table_built == table_full));

endmodule

bind en_hfd_table en_hfd_table_chk u_en_hfd_table_chk (.*);
