// covers: REQ-DMA-005
module en_dma_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       push_valid,
    input logic       push_id,
    input logic       push_data,
    input logic       look_id,
    input logic       pop_valid,
    input logic       watch_id_pick,
    input logic [2:0] watch_index_pick
);

  localparam int Tags = 4;

  logic       push_ready;
  logic       look_valid;
  logic       look_data;
  logic [1:0] id_empty;
  logic [2:0] tag_count;

  en_dma_tagq #(
      .TAGS  (Tags),
      .IDS   (2),
      .DATA_W(1)
  ) dut (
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

  // reset in the first cycle only
  logic started = 1'b0;
  logic settled = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
    settled <= started && rst_n;
  end
  always @(*) begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // bursts are issued with a free tag and retired from a live list
  always @(*) begin
    assume (!push_valid || push_ready);
    assume (!pop_valid || look_valid);
  end

  // one id and one position in its push order are watched, chosen freely in the reset cycle
  logic       watch_id;
  logic [2:0] watch_index;
  always @(posedge clk) begin
    if (!started) begin
      watch_id    <= watch_id_pick;
      watch_index <= watch_index_pick;
    end
  end

  // outstanding bursts per id, and how many are ahead of the watched one
  logic [2:0] count0;
  logic [2:0] count1;
  logic [2:0] push_count;
  logic       watch_pushed;
  logic       watch_live;
  logic [1:0] watch_ahead;

  wire        push0 = push_valid && !push_id;
  wire        push1 = push_valid && push_id;
  wire        pop0 = pop_valid && !look_id;
  wire        pop1 = pop_valid && look_id;
  wire        watch_push = push_valid && (push_id == watch_id);
  wire        watch_pop = pop_valid && (look_id == watch_id);
  wire        watch_now = watch_push && (push_count == watch_index) && !watch_pushed;
  wire        watch_due = watch_pop && watch_live && (watch_ahead == 2'd0);
  wire  [2:0] watch_count = watch_id ? count1 : count0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count0       <= 3'd0;
      count1       <= 3'd0;
      push_count   <= 3'd0;
      watch_pushed <= 1'b0;
      watch_live   <= 1'b0;
      watch_ahead  <= 2'd0;
    end else begin
      count0 <= count0 + {2'd0, push0} - {2'd0, pop0};
      count1 <= count1 + {2'd0, push1} - {2'd0, pop1};
      if (watch_push) begin
        push_count <= push_count + 3'd1;
      end
      if (watch_now) begin
        watch_pushed <= 1'b1;
        watch_live   <= 1'b1;
        watch_ahead  <= watch_count[1:0] - {1'b0, watch_pop};
      end else if (watch_due) begin
        watch_live <= 1'b0;
      end else if (watch_pop && watch_live) begin
        watch_ahead <= watch_ahead - 2'd1;
      end
    end
  end

  // only the watched burst carries a one, so the structure may not move or copy it
  always @(*) begin
    if (push_valid) assume (push_data == watch_now);
  end

  // the watched burst leaves on its own id once every burst pushed before it has left, and
  // nothing else carries it
  always @(*) begin
    if (rst_n && pop_valid) begin
      assert (look_data == watch_due);
    end
  end

  // a list is live exactly while its id has bursts outstanding
  always @(*) begin
    if (rst_n) begin
      assert (look_valid == ((look_id ? count1 : count0) != 3'd0));
      assert (id_empty == {count1 == 3'd0, count0 == 3'd0});
    end
  end

  // no tag is lost or counted twice
  always @(*) begin
    if (rst_n) begin
      assert (tag_count == count0 + count1);
      if (settled) assert (!push_ready || tag_count < Tags);
      if (settled && tag_count < Tags - 1) assert (push_ready);
    end
  end

  // the lists as the design holds them, used only to make the proof inductive
  logic [1:0] list0[4];
  logic [1:0] list1[4];
  always @(*) begin
    list0[0] = dut.list_head[0];
    list1[0] = dut.list_head[1];
    for (int k = 1; k < 4; k++) begin
      list0[k] = dut.tag_next[list0[k-1]];
      list1[k] = dut.tag_next[list1[k-1]];
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (count0 + count1 <= Tags);
      assert ($countones(dut.tag_busy) == count0 + count1);
      assert (!watch_live || watch_ahead < watch_count);
      assert (!watch_live || watch_pushed);
      if (!settled) assert (count0 == 0 && count1 == 0 && !watch_pushed && !push_ready);
      if (settled && push_ready) assert (!dut.tag_busy[dut.tag_free]);
      if (count0 != 0) assert (dut.list_tail[0] == list0[count0-1]);
      if (count1 != 0) assert (dut.list_tail[1] == list1[count1-1]);
      for (int a = 0; a < 4; a++) begin
        if (a < count0) begin
          assert (dut.tag_busy[list0[a]]);
          assert (dut.tag_data[list0[a]] == (watch_live && !watch_id && watch_ahead == a));
          for (int b = 0; b < 4; b++) begin
            if (b < count0 && b != a) assert (list0[a] != list0[b]);
            if (b < count1) assert (list0[a] != list1[b]);
          end
        end
        if (a < count1) begin
          assert (dut.tag_busy[list1[a]]);
          assert (dut.tag_data[list1[a]] == (watch_live && watch_id && watch_ahead == a));
          for (int b = 0; b < 4; b++) begin
            if (b < count1 && b != a) assert (list1[a] != list1[b]);
          end
        end
      end
    end
  end

  // the watched burst can be retired after the tags have wrapped
  always @(*) begin
    if (rst_n) cover (watch_due && watch_index == 3'd5);
  end

endmodule
