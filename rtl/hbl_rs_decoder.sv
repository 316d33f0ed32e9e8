module hbl_rs_decoder #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                    [Cfg.width-1:0] in_data,
    input  hbl_pkg::hbl_ds_side_t                   in_side,
    output logic                    [Cfg.width-1:0] out_data,
    output hbl_pkg::hbl_ds_side_t                   out_side,
    output hbl_pkg::hbl_cw_status_t                 out_status,
    output hbl_pkg::hbl_cw_stat_t                   cw_stat
);

  localparam int unsigned W = Cfg.width;
  localparam int unsigned P = hbl_pkg::cw_words(Cfg);
  localparam int unsigned DATA_WORDS = hbl_pkg::cw_data_words(Cfg);
  localparam int unsigned T = hbl_pkg::DS_RS_T;
  localparam int unsigned LENGTH_BITS = $clog2(hbl_pkg::DS_RS_PARITY + 1);
  localparam int unsigned CORRECTED_BITS = hbl_pkg::CORRECTED_BITS;
  localparam int unsigned FRAME_TAG_BITS = hbl_pkg::FRAME_TAG_BITS;

  // input register, syndromes, 32 solver steps, root search, four stages of
  // the error pipeline and the output register
  localparam int unsigned KEQ_CYCLES = hbl_pkg::DS_RS_PARITY * 32 / W;
  localparam int unsigned LATENCY = 2 * P + KEQ_CYCLES + 7;

  // four codewords are in flight back to back; the rest absorbs cut codewords
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned SLOT_BITS = $clog2(QUEUE_DEPTH);
  localparam int unsigned POINTER_BITS = SLOT_BITS + 1;
  localparam int unsigned CYCLE_BITS = 8;
  localparam int unsigned WORD_COUNT_BITS = $clog2(P + 1);
  localparam int unsigned WORD_INDEX_BITS = $clog2(P);

  localparam int unsigned RAM_DEPTH = 128;
  localparam int unsigned RAM_WIDTH = 64;
  localparam int unsigned RAM_ADDR_BITS = $clog2(RAM_DEPTH);
  localparam int unsigned ROW_WORDS = RAM_WIDTH / W;
  localparam int unsigned READ_AHEAD = LATENCY - 3;

  typedef logic [CYCLE_BITS-1:0] cycle_t;
  typedef logic [WORD_COUNT_BITS-1:0] word_count_t;

  typedef struct packed {
    cycle_t                    start;
    word_count_t               length;
    logic                      closed;
    logic                      complete;
    logic                      first_cw;
    logic                      last_cw;
    logic                      discard;
    logic [FRAME_TAG_BITS-1:0] frame_tag;
    logic                      uncorrectable;
    logic [CORRECTED_BITS-1:0] corrected;
  } descriptor_t;

  // input register and cycle count

  logic                  [W-1:0] in_data_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // sof and parity are regenerated at the output, not carried
  hbl_pkg::hbl_ds_side_t         in_side_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cycle_t                        cycle_q;

  always_ff @(posedge clk) begin
    in_data_q <= in_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_side_q <= '0;
      cycle_q   <= '0;
    end else begin
      in_side_q <= in_side;
      cycle_q   <= cycle_q + 1'b1;
    end
  end

  // codeword tracking

  logic                           open_q;
  word_count_t                    seen_q;
  logic        [   SLOT_BITS-1:0] open_slot_q;

  logic                           word_is_cw;
  logic                           word_start;
  logic                           word_next;
  logic                           word_final;
  logic                           word_complete;
  logic                           word_cut;
  logic                           queue_full;
  logic                           allocate;

  logic        [POINTER_BITS-1:0] alloc_ptr_q;
  logic        [POINTER_BITS-1:0] launch_ptr_q;
  logic        [POINTER_BITS-1:0] free_ptr_q;
  logic        [   SLOT_BITS-1:0] alloc_slot;
  logic        [   SLOT_BITS-1:0] launch_slot;

  assign alloc_slot = alloc_ptr_q[SLOT_BITS-1:0];
  assign launch_slot = launch_ptr_q[SLOT_BITS-1:0];
  assign queue_full = (POINTER_BITS'(alloc_ptr_q - free_ptr_q) == POINTER_BITS'(QUEUE_DEPTH));

  assign word_is_cw = in_side_q.valid && !in_side_q.psbd;
  assign word_start = word_is_cw && in_side_q.cw_start;
  assign word_next = word_is_cw && !in_side_q.cw_start && open_q;
  assign allocate = word_start && !queue_full;

  // a codeword closes on its last word, on an early end mark or when cut
  assign word_final = word_next && (in_side_q.cw_end || (seen_q == word_count_t'(P - 1)));
  assign word_complete = word_next && in_side_q.cw_end && (seen_q == word_count_t'(P - 1));
  assign word_cut = open_q && !word_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      seen_q      <= '0;
      open_slot_q <= '0;
    end else begin
      if (allocate) begin
        open_q      <= 1'b1;
        seen_q      <= word_count_t'(1);
        open_slot_q <= alloc_slot;
      end else if (word_final || word_cut) begin
        open_q <= 1'b0;
      end else if (word_next) begin
        seen_q <= seen_q + 1'b1;
      end
    end
  end

  // syndromes and key equation

  logic                              keq_valid;
  logic            [  SLOT_BITS-1:0] keq_tag;
  hbl_gf_pkg::gf_t [            T:0] lambda;
  hbl_gf_pkg::gf_t [          T-1:0] omega;
  logic            [LENGTH_BITS-1:0] register_length;

  hbl_rs_syndrome_keq #(
      .Cfg     (Cfg),
      .TAG_BITS(SLOT_BITS)
  ) u_syndrome_keq (
      .clk            (clk),
      .rst_n          (rst_n),
      .word_valid     (allocate || word_next),
      .word_first     (allocate),
      .word_last      (word_complete),
      .word_tag       (alloc_slot),
      .word_data      (in_data_q),
      .keq_valid      (keq_valid),
      .keq_tag        (keq_tag),
      .lambda         (lambda),
      .omega          (omega),
      .register_length(register_length)
  );

  // root search and error values

  logic                      verdict_valid;
  logic [     SLOT_BITS-1:0] verdict_tag;
  logic                      verdict_correctable;
  logic [CORRECTED_BITS-1:0] verdict_symbols;
  logic                      err_valid;
  logic                      err_first;
  logic                      err_last;
  logic [     SLOT_BITS-1:0] err_tag;
  logic [             W-1:0] err_word;

  hbl_rs_correct #(
      .Cfg     (Cfg),
      .TAG_BITS(SLOT_BITS)
  ) u_correct (
      .clk                (clk),
      .rst_n              (rst_n),
      .keq_valid          (keq_valid),
      .keq_tag            (keq_tag),
      .lambda             (lambda),
      .omega              (omega),
      .register_length    (register_length),
      .verdict_valid      (verdict_valid),
      .verdict_tag        (verdict_tag),
      .verdict_correctable(verdict_correctable),
      .verdict_symbols    (verdict_symbols),
      .err_valid          (err_valid),
      .err_first          (err_first),
      .err_last           (err_last),
      .err_tag            (err_tag),
      .err_word           (err_word),
      .cw_stat            (cw_stat)
  );

  // descriptor queue

  descriptor_t desc_q[QUEUE_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        desc_q[i] <= '0;
      end
    end else begin
      if (word_cut) begin
        desc_q[open_slot_q].length <= seen_q;
        desc_q[open_slot_q].closed <= 1'b1;
      end else if (word_final) begin
        desc_q[open_slot_q].length   <= seen_q + 1'b1;
        desc_q[open_slot_q].closed   <= 1'b1;
        desc_q[open_slot_q].complete <= word_complete;
      end

      if (allocate) begin
        desc_q[alloc_slot] <= '{
            start: cycle_q,
            length: '0,
            closed: 1'b0,
            complete: 1'b0,
            first_cw: in_side_q.first_cw,
            last_cw: in_side_q.last_cw,
            discard: in_side_q.discard,
            frame_tag: in_side_q.frame_tag,
            uncorrectable: 1'b1,
            corrected: '0
        };
      end

      if (verdict_valid) begin
        desc_q[verdict_tag].uncorrectable <= !verdict_correctable;
        desc_q[verdict_tag].corrected     <= verdict_correctable ? verdict_symbols : '0;
      end
    end
  end

  // output sequencing from the descriptors

  logic                       emit_active_q;
  logic [      SLOT_BITS-1:0] emit_slot_q;
  logic [WORD_INDEX_BITS-1:0] emit_index_q;
  logic                       emit_done;
  logic                       launch;

  assign emit_done = emit_active_q
      && (WORD_COUNT_BITS'(emit_index_q) + 1'b1 == desc_q[emit_slot_q].length);
  assign launch = (launch_ptr_q != alloc_ptr_q)
      && (cycle_t'(cycle_q - desc_q[launch_slot].start) == cycle_t'(READ_AHEAD));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q   <= '0;
      launch_ptr_q  <= '0;
      free_ptr_q    <= '0;
      emit_active_q <= 1'b0;
      emit_slot_q   <= '0;
      emit_index_q  <= '0;
    end else begin
      if (allocate) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (launch) begin
        launch_ptr_q <= launch_ptr_q + 1'b1;
      end
      if (emit_done) begin
        free_ptr_q <= free_ptr_q + 1'b1;
      end

      if (launch) begin
        emit_active_q <= 1'b1;
        emit_slot_q   <= launch_slot;
        emit_index_q  <= '0;
      end else if (emit_done) begin
        emit_active_q <= 1'b0;
      end else if (emit_active_q) begin
        emit_index_q <= emit_index_q + 1'b1;
      end
    end
  end

  // delay buffer, data only

  logic                     ram_wr_en;
  logic [RAM_ADDR_BITS-1:0] ram_wr_addr;
  logic [    RAM_WIDTH-1:0] ram_wr_data;
  logic [RAM_ADDR_BITS-1:0] ram_rd_addr;
  logic [    RAM_WIDTH-1:0] ram_rd_data;
  logic [            W-1:0] delayed_word;

  if (ROW_WORDS == 1) begin : g_row_single
    assign ram_wr_en    = word_is_cw;
    assign ram_wr_addr  = cycle_q[RAM_ADDR_BITS-1:0];
    assign ram_wr_data  = in_data_q;
    assign ram_rd_addr  = RAM_ADDR_BITS'(cycle_q - cycle_t'(READ_AHEAD));
    assign delayed_word = ram_rd_data;
  end else begin : g_row_pair
    // two consecutive words share a row, the even cycle in the low half
    logic   [W-1:0] even_word_q;
    logic           even_valid_q;
    logic           read_half_q;
    cycle_t         read_cycle;

    assign read_cycle = cycle_q - cycle_t'(READ_AHEAD);

    always_ff @(posedge clk) begin
      if (!cycle_q[0]) begin
        even_word_q <= in_data_q;
      end
      read_half_q <= read_cycle[0];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        even_valid_q <= 1'b0;
      end else if (!cycle_q[0]) begin
        even_valid_q <= word_is_cw;
      end
    end

    assign ram_wr_en    = cycle_q[0] && (even_valid_q || word_is_cw);
    assign ram_wr_addr  = cycle_q[RAM_ADDR_BITS:1];
    assign ram_wr_data  = {in_data_q, even_word_q};
    assign ram_rd_addr  = read_cycle[RAM_ADDR_BITS:1];
    assign delayed_word = read_half_q ? ram_rd_data[RAM_WIDTH-1-:W] : ram_rd_data[W-1:0];
  end

  hbl_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_delay_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (1'b1),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // output register

  always_ff @(posedge clk) begin
    if (emit_active_q) begin
      out_data <= delayed_word ^ (err_valid ? err_word : '0);
    end else begin
      out_data <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_side   <= '0;
      out_status <= '0;
    end else begin
      out_side   <= '0;
      out_status <= '0;
      if (emit_active_q) begin
        out_side.valid <= 1'b1;
        out_side.cw_start <= (emit_index_q == '0);
        out_side.cw_end    <= desc_q[emit_slot_q].complete && (emit_index_q == WORD_INDEX_BITS'(P - 1));
        out_side.parity <= (emit_index_q >= WORD_INDEX_BITS'(DATA_WORDS));
        out_side.first_cw <= desc_q[emit_slot_q].first_cw;
        out_side.last_cw <= desc_q[emit_slot_q].last_cw;
        out_side.discard <= desc_q[emit_slot_q].discard;
        out_side.frame_tag <= desc_q[emit_slot_q].frame_tag;
        out_status.corrected <= desc_q[emit_slot_q].corrected;
        out_status.uncorrectable <= desc_q[emit_slot_q].uncorrectable;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (LATENCY <= hbl_pkg::decode_latency_max(Cfg))
    else $fatal(1, "decoder latency %0d over the limit", LATENCY);
    assert (READ_AHEAD < ROW_WORDS * RAM_DEPTH)
    else $fatal(1, "delay buffer too shallow for latency %0d", LATENCY);
  end

  ap_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) word_start |-> !queue_full)
  else $error("descriptor queue overflow, codeword dropped");

  ap_launch_closed :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> desc_q[launch_slot].closed)
  else $error("codeword due at the output before its length is known");

  ap_launch_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> !emit_active_q || emit_done)
  else $error("codeword due at the output while the previous one is still leaving");

  ap_errors_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit_active_q && desc_q[emit_slot_q].complete
      |-> err_valid && (err_tag == emit_slot_q) && (err_first == (emit_index_q == '0))
          && (err_last == (emit_index_q == WORD_INDEX_BITS'(P - 1))))
  else $error("error word out of step with the delayed codeword");

  ap_no_stray_errors :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> emit_active_q)
  else $error("error word with no codeword leaving");

  ap_verdict_for_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> desc_q[verdict_tag].closed && desc_q[verdict_tag].complete)
  else $error("verdict for a codeword that did not complete");

  ap_verdict_before_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> !(emit_active_q && emit_slot_q == verdict_tag))
  else $error("verdict arrived after the codeword started to leave");

  ap_stat_with_last_word :
  assert property (@(posedge clk) disable iff (!rst_n) cw_stat.valid |-> out_side.cw_end)
  else $error("codeword statistics not on the last output word");
`endif

endmodule
