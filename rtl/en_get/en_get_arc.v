module en_get_arc (
    input wire clk,
    input wire rst_n,

    // result of each MIGRATE admission
    input wire       mres_valid,
    input wire       mres_ready,
    input wire [3:0] mres_job,
    input wire       mres_fmt,

    // phase b stream of the control part
    input  wire         bstr_valid,
    output wire         bstr_ready,
    input  wire [255:0] bstr_data,
    input  wire [  5:0] bstr_bytes,
    input  wire         bstr_last,
    input  wire         bmig_valid,
    output wire         bmig_ready,
    input  wire [  3:0] bmig_job,

    // object of a GET to the output part
    output wire         gstr_valid,
    input  wire         gstr_ready,
    output wire [255:0] gstr_data,
    output wire [  5:0] gstr_bytes,
    output wire         gstr_last,
    output wire         gstr_bad,

    // object of a MIGRATE to en_hfc
    output wire         mobj_valid,
    input  wire         mobj_ready,
    output wire [255:0] mobj_data,
    output wire [  5:0] mobj_bytes,
    output wire         mobj_last,
    output wire [  3:0] mobj_job,
    output wire [ 31:0] mobj_clen,

    // go of a MIGRATE, from the control part to en_stripe
    input  wire       cgo_valid,
    output wire       cgo_ready,
    input  wire [3:0] cgo_job,
    input  wire       cgo_ok,
    output wire       mgo_valid,
    input  wire       mgo_ready,
    output wire [3:0] mgo_job,
    output wire       mgo_ok,

    output wire [2:0] hfd_busy
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer HFD_USER_W = 1 + EN_JOB_W;

  // format of the new tier of each MIGRATE, kept from its result
  reg [EN_JOBS-1:0] mig_fmt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mig_fmt <= {EN_JOBS{1'b0}};
    else if (mres_valid && mres_ready) mig_fmt[mres_job] <= mres_fmt;
  end

  // phase b objects through the archive decoder, one at a time in stream order. a MIGRATE into
  // an archive tier keeps its archive blocks as they are stored.
  wire                  hin_valid = bstr_valid || bmig_valid;
  wire                  hin_ready;
  wire                  hin_decode = !bmig_valid || !mig_fmt[bmig_job];
  wire                  hout_valid;
  wire                  hout_ready;
  wire [         255:0] hout_data;
  wire [           5:0] hout_bytes;
  wire                  hout_last;
  wire [HFD_USER_W-1:0] hout_user;
  wire                  hout_bad;
  // verilator lint_off UNUSEDSIGNAL
  wire [           3:0] hout_rej;
  // verilator lint_on UNUSEDSIGNAL
  wire                  hout_mig = hout_user[HFD_USER_W-1];

  wire                  pack_in_ready;
  wire                  bad_in_ready;
  wire                  bad_valid;

  assign bstr_ready = hin_ready;
  assign bmig_ready = hin_ready;

  en_hfd #(
      .USER_W(HFD_USER_W)
  ) u_hfd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hin_valid),
      .in_ready (hin_ready),
      .in_data  (bstr_data),
      .in_bytes (bstr_bytes),
      .in_last  (bstr_last),
      .in_decode(hin_decode),
      .in_user  ({bmig_valid, bmig_job}),
      .out_valid(hout_valid),
      .out_ready(hout_ready),
      .out_data (hout_data),
      .out_bytes(hout_bytes),
      .out_last (hout_last),
      .out_user (hout_user),
      .out_bad  (hout_bad),
      .out_rej  (hout_rej),
      .busy     (hfd_busy)
  );

  // a MIGRATE leaves only once the GET before it has left the packer, so objects stay in order
  assign hout_ready = hout_valid && (hout_mig ? mobj_ready && !bad_valid : pack_in_ready && bad_in_ready);
  assign mobj_valid = hout_valid && hout_mig && !bad_valid;
  assign mobj_data = hout_data;
  assign mobj_bytes = hout_bytes;
  assign mobj_last = hout_last;
  assign mobj_job = hout_user[EN_JOB_W-1:0];

  // en_hfd ends a word at every block boundary, while the block parser needs full words inside
  // an object, so a GET is packed again. whether a block of the object was bad travels beside
  // the packer, one entry per object, and is given with the object's last word.
  wire         get_take = hout_valid && !hout_mig && pack_in_ready && bad_in_ready;
  wire         pack_valid;
  wire         pack_ready;
  wire [255:0] pack_data;
  wire [  5:0] pack_bytes;
  wire         pack_last;
  reg          get_bad;
  wire         bad_head;
  // verilator lint_off UNUSEDSIGNAL
  wire [  1:0] bad_count;
  // verilator lint_on UNUSEDSIGNAL

  en_pack #(
      .IN_BYTES (32),
      .OUT_BYTES(32)
  ) u_get_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hout_valid && !hout_mig && bad_in_ready),
      .in_ready (pack_in_ready),
      .in_data  (hout_data),
      .in_bytes (hout_bytes),
      .in_last  (hout_last),
      .out_valid(pack_valid),
      .out_ready(pack_ready),
      .out_data (pack_data),
      .out_bytes(pack_bytes),
      .out_last (pack_last)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) get_bad <= 1'b0;
    else if (get_take) get_bad <= !hout_last && (get_bad || hout_bad);
  end

  en_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_get_bad (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (get_take && hout_last),
      .in_ready (bad_in_ready),
      .in_data  (get_bad || hout_bad),
      .out_valid(bad_valid),
      .out_ready(gstr_valid && gstr_ready && gstr_last),
      .out_data (bad_head),
      .count    (bad_count)
  );

  assign pack_ready = gstr_ready && (!pack_last || bad_valid);
  assign gstr_valid = pack_valid && (!pack_last || bad_valid);
  assign gstr_data  = pack_data;
  assign gstr_bytes = pack_bytes;
  assign gstr_last  = pack_last;
  assign gstr_bad   = pack_last && bad_head;

  // clen of the MIGRATE stream as it leaves the decoder, and whether a block of it was bad
  wire        mobj_take = mobj_valid && mobj_ready;
  reg  [31:0] mobj_count;
  reg         mobj_bad;

  assign mobj_clen = mobj_count + {26'd0, mobj_bytes};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mobj_count <= 32'd0;
      mobj_bad   <= 1'b0;
    end else if (mobj_take) begin
      mobj_count <= mobj_last ? 32'd0 : mobj_clen;
      mobj_bad   <= !mobj_last && (mobj_bad || hout_bad);
    end
  end

  // the go of a MIGRATE waits until the decoder has passed its whole object, and carries ok = 0
  // when a block of it was bad. each of the two job slots has at most one MIGRATE in flight, so
  // two entries never fill.
  wire fin_in_valid = mobj_take && mobj_last;
  wire fin_valid;
  wire fin_bad;
  // verilator lint_off UNUSEDSIGNAL
  wire fin_in_ready;
  wire [1:0] fin_count;
  // verilator lint_on UNUSEDSIGNAL

  en_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_mig_fin (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fin_in_valid),
      .in_ready (fin_in_ready),
      .in_data  (mobj_bad || hout_bad),
      .out_valid(fin_valid),
      .out_ready(mgo_valid && mgo_ready),
      .out_data (fin_bad),
      .count    (fin_count)
  );

  assign mgo_valid = cgo_valid && fin_valid;
  assign mgo_job   = cgo_job;
  assign mgo_ok    = cgo_ok && !fin_bad;
  assign cgo_ready = mgo_ready && fin_valid;

endmodule
