module hbl_xgtc_ploam_rx #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    localparam int unsigned W = Cfg.width,
    // kept for the common unit header
    /* verilator lint_off UNUSEDPARAM */
    localparam int unsigned LANES = W / 32
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                                              clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  hbl_xgtc_pkg::hbl_xgtc_frame_t                                     frame,
    input  hbl_xgtc_pkg::hbl_xgtc_unit_t                                      unit,
    input  logic                              [hbl_xgtc_pkg::ONU_ID_BITS-1:0] onu_id,
    input  logic                                                              onu_id_valid,
    input  logic                                                              rd_en,
    input  logic                              [                          3:0] rd_word,
    output logic                                                              rd_valid,
    output logic                              [                         31:0] rd_data,
    input  logic                                                              pop,
    output logic                              [                          4:0] count,
    output hbl_xgtc_pkg::hbl_ploam_rx_event_t                                 events
);

  import hbl_pkg::*;
  import hbl_xgtc_pkg::*;

  localparam int unsigned DEPTH = Cfg.ploam_rx_depth;
  localparam int unsigned SLOT_BITS = $clog2(DEPTH);
  localparam int unsigned LOW_UNITS = 4;
  localparam int unsigned HIGH_UNITS = 2;
  localparam int unsigned HIGH_BIT = 2;
  localparam int unsigned UNIT_BITS = 64;
  localparam int unsigned INDEX_BITS = 3;
  localparam int unsigned COUNT_BITS = 5;
  localparam int unsigned WORD_BITS = 32;
  localparam int unsigned WORD_INDEX_BITS = 4;
  localparam int unsigned SFC_HIGH_BITS = SFC_BITS - WORD_BITS;
  localparam int unsigned ONU_ID_FIELD_BITS = 16;

  localparam logic [WORD_INDEX_BITS-1:0] WORD_ERRORED_SFC = 4'd12;
  localparam logic [WORD_INDEX_BITS-1:0] WORD_SFC_LOW = 4'd13;
  localparam logic [SLOT_BITS-1:0] LAST_SLOT = SLOT_BITS'(DEPTH - 1);
  localparam logic [COUNT_BITS-1:0] FULL = COUNT_BITS'(DEPTH);

  if (LOW_UNITS + HIGH_UNITS != PLOAM_UNITS || (1 << SLOT_BITS) != DEPTH) begin : g_bad_depth
    $error("the PLOAM store needs a power-of-two depth and six units a message");
  end

  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [INDEX_BITS-1:0] index_t;

  function automatic slot_t next_slot(slot_t slot);
    return (slot == LAST_SLOT) ? '0 : slot + 1'b1;
  endfunction

  // frame SFC

  logic [SFC_BITS-1:0] frame_sfc_q;

  always_ff @(posedge clk) begin
    if (frame.valid) begin
      frame_sfc_q <= frame.sfc;
    end
  end

  // address filter and room, decided on a message's first unit

  logic [COUNT_BITS-1:0] count_q;

  logic ploam_unit;
  logic [ONU_ID_BITS-1:0] message_onu_id;
  logic addressed;
  logic room;

  assign ploam_unit = unit.valid && (unit.kind == HBL_UNIT_PLOAM);
  assign message_onu_id = unit.data[UNIT_BITS-ONU_ID_FIELD_BITS+:ONU_ID_BITS];
  assign addressed = (message_onu_id == ONU_ID_BROADCAST) ||
      (onu_id_valid && (message_onu_id == onu_id));
  assign room = count_q != FULL;

  // message being written

  logic open_q;
  logic keep_q;
  logic drop_q;
  logic errored_q;
  index_t index_q;
  logic [SFC_BITS-1:0] message_sfc_q;

  logic keep;
  logic drop;
  logic message_errored;
  index_t index;
  logic commit;

  assign keep = unit.first ? (addressed && room) : keep_q;
  assign drop = unit.first ? (addressed && !room) : drop_q;
  assign index = unit.first ? '0 : index_q;
  assign message_errored = unit.errored || (!unit.first && errored_q);
  assign commit = ploam_unit && unit.last && keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      keep_q <= 1'b0;
      drop_q <= 1'b0;
      errored_q <= 1'b0;
      index_q <= '0;
    end else if (ploam_unit) begin
      open_q <= !unit.last;
      keep_q <= keep;
      drop_q <= drop;
      errored_q <= message_errored;
      index_q <= index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ploam_unit && unit.first) begin
      message_sfc_q <= frame_sfc_q;
    end
  end

  // committed messages

  slot_t write_slot_q;
  slot_t read_slot_q;
  logic popped;

  logic [DEPTH-1:0] slot_errored_q;
  index_t [DEPTH-1:0] slot_units_q;
  logic [DEPTH-1:0][SFC_BITS-1:0] slot_sfc_q;

  // a pop acts on the messages held before the edge, so a pop on an empty
  // FIFO never removes a message committed in the same cycle
  assign popped = pop && (count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= '0;
      read_slot_q <= '0;
      count_q <= '0;
      slot_errored_q <= '0;
      slot_units_q <= '0;
    end else begin
      if (commit) begin
        write_slot_q <= next_slot(write_slot_q);
        slot_errored_q[write_slot_q] <= message_errored;
        slot_units_q[write_slot_q] <= index + 1'b1;
      end
      if (popped) begin
        read_slot_q <= next_slot(read_slot_q);
      end
      count_q <= count_q + COUNT_BITS'(commit) - COUNT_BITS'(popped);
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      slot_sfc_q[write_slot_q] <= unit.first ? frame_sfc_q : message_sfc_q;
    end
  end

  logic unused_frame;
  assign unused_frame = ^{frame.bwmap_len, frame.ploam_count};

  // message storage, units 0 to 3 of each slot in one bank, 4 and 5 in another
  //
  // Each bank is a power of two deep and is addressed by the slot and the
  // unit index bits, so no read address can pass the end and no sum is
  // needed.

  logic [UNIT_BITS-1:0] low_data;
  logic [UNIT_BITS-1:0] high_data;
  logic [UNIT_BITS-1:0] ram_data;
  logic ram_read;
  logic [WORD_INDEX_BITS-1:0] word;
  index_t read_index;
  logic high_read_q;

  assign word = rd_word;
  assign ram_read = rd_en && (word < WORD_ERRORED_SFC);
  assign read_index = index_t'(word[WORD_INDEX_BITS-1:1]);

  hbl_ram_1r1w #(
      .DEPTH(DEPTH * LOW_UNITS),
      .WIDTH(UNIT_BITS)
  ) u_low_units (
      .clk    (clk),
      .wr_en  (ploam_unit && keep && !index[HIGH_BIT]),
      .wr_addr({write_slot_q, index[HIGH_BIT-1:0]}),
      .wr_data(unit.data),
      .rd_en  (ram_read && !read_index[HIGH_BIT]),
      .rd_addr({read_slot_q, read_index[HIGH_BIT-1:0]}),
      .rd_data(low_data)
  );

  hbl_ram_1r1w #(
      .DEPTH(DEPTH * HIGH_UNITS),
      .WIDTH(UNIT_BITS)
  ) u_high_units (
      .clk    (clk),
      .wr_en  (ploam_unit && keep && index[HIGH_BIT]),
      .wr_addr({write_slot_q, index[0]}),
      .wr_data(unit.data),
      .rd_en  (ram_read && read_index[HIGH_BIT]),
      .rd_addr({read_slot_q, read_index[0]}),
      .rd_data(high_data)
  );

  always_ff @(posedge clk) begin
    if (ram_read) begin
      high_read_q <= read_index[HIGH_BIT];
    end
  end

  assign ram_data = high_read_q ? high_data : low_data;

  // read pipeline

  logic read_q;
  logic [WORD_INDEX_BITS-1:0] word_q;
  logic present_q;
  logic head_errored_q;
  logic [SFC_BITS-1:0] head_sfc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      word_q <= '0;
      present_q <= 1'b0;
      head_errored_q <= 1'b0;
    end else begin
      read_q <= rd_en;
      if (rd_en) begin
        word_q <= word;
        // an empty FIFO reads 0, and so do the words of units that a
        // truncation cut off
        present_q <= (count_q != '0) && ((word >= WORD_ERRORED_SFC) ||
            (index_t'(word[WORD_INDEX_BITS-1:1]) < slot_units_q[read_slot_q]));
        head_errored_q <= slot_errored_q[read_slot_q];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      head_sfc_q <= slot_sfc_q[read_slot_q];
    end
  end

  logic [WORD_BITS-1:0] read_word;

  always_comb begin
    read_word = '0;
    if (word_q == WORD_ERRORED_SFC) begin
      read_word = {
        head_errored_q, (WORD_BITS - 1 - SFC_HIGH_BITS)'(0), head_sfc_q[SFC_BITS-1:WORD_BITS]
      };
    end else if (word_q == WORD_SFC_LOW) begin
      read_word = head_sfc_q[WORD_BITS-1:0];
    end else if (word_q < WORD_ERRORED_SFC) begin
      read_word = word_q[0] ? ram_data[WORD_BITS-1:0] : ram_data[UNIT_BITS-1:WORD_BITS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      rd_data  <= '0;
    end else begin
      rd_valid <= read_q;
      if (read_q) begin
        rd_data <= present_q ? read_word : '0;
      end
    end
  end

  // events

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.received <= commit;
      events.errored <= commit && message_errored;
      events.dropped_full <= ploam_unit && unit.last && drop;
    end
  end

  assign count = count_q;

`ifndef SYNTHESIS
  ap_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= FULL)
  else $error("more messages held than the depth");

  ap_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ploam_unit && unit.first && keep |-> count_q < FULL)
  else $error("a message started in a full FIFO");

  ap_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count_q == '0 || count_q == FULL) |-> write_slot_q == read_slot_q)
  else $error("head and tail disagree with the count");

  ap_empty_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && count_q == '0 && !commit |=> count_q == '0)
  else $error("a pop on an empty FIFO changed the count");

  ap_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> ##2 rd_valid)
  else $error("read data not two cycles after the read");

  ap_read_only_after :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> $past(rd_en, 2))
  else $error("read data without a read");

  ap_unit_order :
  assert property (@(posedge clk) disable iff (!rst_n) ploam_unit |-> (unit.first == !open_q))
  else $error("a PLOAM unit out of message order");

  ap_message_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      ploam_unit && !unit.first |-> index_q < index_t'(PLOAM_UNITS))
  else $error("a PLOAM message longer than six units");

  ap_short_message_errored :
  assert property (@(posedge clk) disable iff (!rst_n)
      ploam_unit && unit.last && (index != index_t'(PLOAM_UNITS - 1)) |-> unit.errored)
  else $error("a short PLOAM message without the errored mark");

  ap_frame_between_messages :
  assert property (@(posedge clk) disable iff (!rst_n) frame.valid |-> !open_q)
  else $error("a frame record inside a PLOAM message");

  ap_empty_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en && count_q == '0 |-> ##2 rd_data == '0)
  else $error("a read of an empty FIFO returned data");
`endif

endmodule
