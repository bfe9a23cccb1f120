module en_get_ctl_cpl (
    input wire clk,
    input wire rst_n,

    // slot flags
    input wire [1:0] tab_used,
    input wire [1:0] tab_ready,
    input wire [1:0] tab_scrub,
    input wire [1:0] tab_invalid,
    input wire [1:0] tab_dma,
    input wire [1:0] tab_unrec,
    input wire [1:0] tab_corrupt,
    input wire [1:0] tab_singular,
    input wire [1:0] tab_decoded,
    input wire [1:0] tab_gend,
    input wire [1:0] tab_bdone,
    input wire [1:0] tab_mask_wait,
    input wire [1:0] tab_rec_ok,
    input wire [1:0] tab_mig,
    input wire [1:0] tab_rel,
    input wire [1:0] tab_refused,
    input wire [1:0] tab_mgo,
    input wire [1:0] tab_mdone,
    input wire [1:0] tab_mdone_ok,
    input wire [1:0] tab_hold,

    // fields of the completing slot
    output wire        slot,
    output wire        load,
    input  wire [ 3:0] info_job,
    input  wire [ 7:0] info_mstatus,
    input  wire [ 1:0] info_tier,
    input  wire [ 2:0] info_profile,
    input  wire [ 1:0] info_unit,
    input  wire [ 3:0] info_pool,
    input  wire [31:0] info_clen,
    input  wire [31:0] info_len,
    input  wire [ 1:0] info_ntier,
    input  wire [ 2:0] info_nprofile,
    input  wire [ 1:0] info_nunit,
    input  wire [ 3:0] info_npool,
    input  wire [ 4:0] info_nk,
    input  wire [ 2:0] info_nm,
    input  wire [31:0] info_nclen,
    input  wire [19:0] info_erase,
    input  wire [19:0] info_surv,
    input  wire [19:0] info_fail,
    input  wire [31:0] info_count,
    input  wire [31:0] info_auxlen,
    input  wire [15:0] job_err,

    // completions to the host
    output reg         gcpl_valid,
    input  wire        gcpl_ready,
    output reg  [ 3:0] gcpl_job,
    output reg  [ 7:0] gcpl_status,
    output reg  [ 1:0] gcpl_tier,
    output reg  [ 2:0] gcpl_profile,
    output reg  [ 1:0] gcpl_unit,
    output reg  [ 3:0] gcpl_pool,
    output reg  [31:0] gcpl_clen,
    output reg  [31:0] gcpl_len,
    output reg  [63:0] gcpl_result,
    output reg         gcpl_rel,

    // go of the re-striped object
    output wire       mgo_slot,
    output wire       mgo_load,
    input  wire [3:0] mgo_info_job,
    output reg        mgo_valid,
    input  wire       mgo_ready,
    output reg  [3:0] mgo_job,
    output reg        mgo_ok,

    // a migrate holds both roles of en_rs from intake until its completion is taken
    output wire mig_any
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SLOTS = 2;

  reg cpl_mig;

  // a slot whose early stripe is still in flight keeps its fields until the stripe is out, and
  // a singular GET sends no gjob, so no gend comes back for it
  wire [SLOTS-1:0] slot_done = tab_used & ~tab_hold & (tab_ready | tab_decoded & tab_bdone &
      (tab_scrub & ~tab_mask_wait | tab_mig & tab_mdone |
       ~tab_scrub & ~tab_mig & (tab_gend | tab_singular)));
  wire cs_dma = tab_dma[slot] || job_err[info_job];
  wire cs_fields = tab_rec_ok[slot];
  wire [15:0] cs_count16 = info_count[31:16] != 16'd0 ? 16'hFFFF : info_count[15:0];
  wire cs_over = info_count > info_auxlen;

  assign load = slot_done != {SLOTS{1'b0}} && (!gcpl_valid || gcpl_ready);
  assign slot = !slot_done[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gcpl_valid <= 1'b0;
    else if (load) gcpl_valid <= 1'b1;
    else if (gcpl_ready) gcpl_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (load) begin
      gcpl_job <= info_job;
      gcpl_rel <= tab_rel[slot];
      cpl_mig  <= tab_mig[slot];
      if (tab_invalid[slot]) gcpl_status <= EN_ST_INVALID;
      else if (tab_refused[slot]) gcpl_status <= info_mstatus;
      else if (tab_rel[slot] && tab_mdone_ok[slot]) gcpl_status <= EN_ST_OK;
      else if (cs_dma) gcpl_status <= EN_ST_DMA_ERROR;
      else if (tab_singular[slot]) gcpl_status <= EN_ST_SINGULAR;
      else if (tab_rel[slot]) gcpl_status <= EN_ST_DATA_CORRUPT;
      else if (tab_unrec[slot]) gcpl_status <= EN_ST_UNRECOVERABLE;
      else if (tab_corrupt[slot]) gcpl_status <= EN_ST_DATA_CORRUPT;
      else gcpl_status <= EN_ST_OK;
      gcpl_tier    <= cs_fields ? info_tier : 2'd0;
      gcpl_profile <= cs_fields ? info_profile : 3'd0;
      gcpl_unit    <= cs_fields ? info_unit : 2'd0;
      gcpl_pool    <= cs_fields ? info_pool : 4'd0;
      gcpl_clen    <= cs_fields ? info_clen : 32'd0;
      gcpl_len     <= cs_fields ? info_len : 32'd0;
      if (tab_rel[slot]) begin
        gcpl_tier    <= info_ntier;
        gcpl_profile <= info_nprofile;
        gcpl_unit    <= info_nunit;
        gcpl_pool    <= info_npool;
      end
      if (tab_rel[slot] && tab_mdone_ok[slot]) gcpl_clen <= info_nclen;
      if (tab_refused[slot] && info_mstatus != EN_ST_UNCHANGED) begin
        gcpl_tier    <= 2'd0;
        gcpl_profile <= 3'd0;
        gcpl_unit    <= 2'd0;
        gcpl_pool    <= 4'd0;
        gcpl_clen    <= 32'd0;
        gcpl_len     <= 32'd0;
      end
      if (!cs_fields || tab_refused[slot]) gcpl_result <= 64'd0;
      else if (tab_rel[slot]) begin
        gcpl_result <= {12'd0, info_erase, 16'd0, 5'd0, info_nm, 3'd0, info_nk};
      end else if (tab_scrub[slot]) begin
        gcpl_result <= {12'd0, info_fail, 15'd0, cs_over, cs_count16};
      end else begin
        gcpl_result <= {12'd0, info_surv, 12'd0, info_erase};
      end
    end
  end

  assign mig_any  = (tab_used & tab_mig) != {SLOTS{1'b0}} || gcpl_valid && cpl_mig;

  // go and done of the re-striped object
  assign mgo_slot = !tab_mgo[0];
  assign mgo_load = tab_mgo != {SLOTS{1'b0}} && (!mgo_valid || mgo_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mgo_valid <= 1'b0;
    else if (mgo_load) mgo_valid <= 1'b1;
    else if (mgo_ready) mgo_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (mgo_load) begin
      mgo_job <= mgo_info_job;
      mgo_ok  <= !tab_corrupt[mgo_slot] && !tab_singular[mgo_slot] && !tab_dma[mgo_slot] &&
          !job_err[mgo_info_job];
    end
  end

endmodule
