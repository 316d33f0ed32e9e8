module hbl_us_payload #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64,
    parameter int unsigned RECORD_BITS = 5,
    parameter int unsigned PTR_BITS = 7,
    parameter int unsigned ADDR_BITS = 7,
    parameter int unsigned UNIT_BITS = 17,
    localparam int unsigned W = Cfg.width,
    localparam int unsigned LANES = 2 * W / hbl_pkg::US_WORD_BITS
) (
    input  logic                                clk,
    // rst_n also disables the checks at the end of the module
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                issue_valid,
    input  logic [                PTR_BITS-1:0] issue_count,
    input  logic [hbl_pkg::GRANT_WORD_BITS-1:0] issue_length,
    input  logic [                PTR_BITS-1:0] close_count,
    input  logic [                PTR_BITS-1:0] release_count,
    input  logic                                s_axis_tvalid,
    output logic                                s_axis_tready,
    input  logic [                     2*W-1:0] s_axis_tdata,
    input  logic [                   LANES-1:0] s_axis_tkeep,
    input  logic                                s_axis_tlast,
    output logic                                packet_done,
    output logic [                PTR_BITS-1:0] packet_index,
    output logic                                packet_mismatch,
    input  logic [                PTR_BITS-1:0] query_packet,
    output logic [               UNIT_BITS-1:0] query_units,
    output logic [               ADDR_BITS-1:0] query_base,
    input  logic                                rd_en,
    input  logic [                PTR_BITS-1:0] rd_packet,
    input  logic [               ADDR_BITS-1:0] rd_addr,
    output logic [                     2*W-1:0] rd_data
);

  import hbl_pkg::*;

  localparam int unsigned DEPTH = 2 ** ADDR_BITS;
  localparam int unsigned RECORDS = 2 ** RECORD_BITS;
  // one more packet can be open than the builder holds, so the slots double
  localparam int unsigned OPEN = 2 * BUILDER_BURSTS;
  localparam int unsigned OPEN_BITS = $clog2(OPEN);
  localparam int unsigned LANE_COUNT_BITS = $clog2(LANES + 1);

  typedef logic [PTR_BITS-1:0] ptr_t;
  typedef logic [ADDR_BITS:0] level_t;
  typedef logic [UNIT_BITS-1:0] units_t;
  typedef logic [GRANT_WORD_BITS-1:0] length_t;

  function automatic logic is_older(ptr_t a, ptr_t b);
    ptr_t diff;
    diff = a - b;
    return diff[PTR_BITS-1];
  endfunction

  // slots and records are selected by the low bits of a burst count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [OPEN_BITS-1:0] open_slot(ptr_t packet);
    return OPEN_BITS'(packet);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // packet lengths, by issue order

  length_t [RECORDS-1:0] length_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_q <= '0;
    end else if (issue_valid) begin
      length_q[issue_count[RECORD_BITS-1:0]] <= issue_length;
    end
  end

  // write side

  ptr_t                          packet_q;
  units_t  [           OPEN-1:0] units_q;
  level_t  [           OPEN-1:0] start_q;
  units_t                        total_q;
  level_t                        tail_q;
  level_t                        head_q;
  length_t                       length;
  logic                          active;
  logic                          closed;
  logic                          discarding;
  logic                          room;
  logic                          accept;
  logic                          write;
  logic    [LANE_COUNT_BITS-1:0] keep_count;
  units_t                        total_next;
  level_t                        tail_next;

  assign length        = length_q[packet_q[RECORD_BITS-1:0]];
  assign active        = packet_q != issue_count;
  assign closed        = is_older(packet_q, close_count);
  assign discarding    = closed || units_q[open_slot(packet_q)] >= UNIT_BITS'(length);
  assign room          = (tail_q - head_q) < level_t'(DEPTH);

  assign s_axis_tready = active && (discarding || room);
  assign accept        = s_axis_tvalid && s_axis_tready;
  assign write         = accept && !discarding && keep_count != '0;

  always_comb begin
    keep_count = '0;
    for (int i = 0; i < LANES; i++) begin
      keep_count += LANE_COUNT_BITS'(s_axis_tkeep[i]);
    end
  end

  // saturating count of every word received, for the length check
  always_comb begin
    total_next = total_q + UNIT_BITS'(keep_count);
    if (total_next < total_q) begin
      total_next = '1;
    end
  end

  assign tail_next = write ? tail_q + 1'b1 : tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_q <= '0;
      units_q  <= '0;
      start_q  <= '0;
      total_q  <= '0;
      tail_q   <= '0;
    end else begin
      tail_q <= tail_next;
      if (write) begin
        units_q[open_slot(packet_q)] <= units_q[open_slot(packet_q)] + UNIT_BITS'(keep_count);
      end
      if (accept && s_axis_tlast) begin
        packet_q                          <= packet_q + 1'b1;
        units_q[open_slot(packet_q+1'b1)] <= '0;
        start_q[open_slot(packet_q+1'b1)] <= tail_next;
        total_q                           <= '0;
      end else if (accept) begin
        total_q <= total_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_done     <= 1'b0;
      packet_index    <= '0;
      packet_mismatch <= 1'b0;
    end else begin
      packet_done     <= accept && s_axis_tlast;
      packet_index    <= packet_q;
      packet_mismatch <= total_next != UNIT_BITS'(length);
    end
  end

  // read progress in the oldest packet still being read
  logic                   progress_valid_q;
  ptr_t                   progress_packet_q;
  logic   [ADDR_BITS-1:0] progress_addr_q;
  level_t                 progress_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_valid_q  <= 1'b0;
      progress_packet_q <= '0;
      progress_addr_q   <= '0;
    end else if (rd_en) begin
      progress_valid_q  <= 1'b1;
      progress_packet_q <= rd_packet;
      progress_addr_q   <= rd_addr;
    end
  end

  // the beat last read is still held, so a level of zero means a full buffer
  always_comb begin
    progress_level = {1'b0, tail_q[ADDR_BITS-1:0] - progress_addr_q};
    if (progress_level == '0) begin
      progress_level = level_t'(DEPTH);
    end
  end

  // buffer space is freed up to the beat last read of the oldest packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (is_older(packet_q, release_count)) begin
      head_q <= tail_q;
    end else if (progress_valid_q && progress_packet_q == release_count) begin
      head_q <= tail_q - progress_level;
    end else begin
      head_q <= start_q[open_slot(release_count)];
    end
  end

  // generator queries

  assign query_units = is_older(packet_q, query_packet) ? '0 : units_q[open_slot(query_packet)];
  assign query_base  = start_q[open_slot(query_packet)][ADDR_BITS-1:0];

  hbl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(2 * W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(tail_q[ADDR_BITS-1:0]),
      .wr_data(s_axis_tdata),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

`ifndef SYNTHESIS
  logic [LANES:0] keep_prefix;

  always_comb begin
    keep_prefix = '0;
    for (int j = 0; j <= LANES; j++) begin
      keep_prefix[j] = s_axis_tkeep == ~(LANES'({LANES{1'b1}}) >> j);
    end
  end

  ap_tready_needs_packet :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> active)
  else $error("payload ready without an issued packet");

  ap_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("payload valid dropped before ready");

  ap_tdata_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> $stable(
      {s_axis_tdata, s_axis_tkeep, s_axis_tlast}
  ))
  else $error("payload beat changed before ready");

  ap_keep_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid |-> |keep_prefix)
  else $error("payload keep is not a run of leading lanes");

  ap_keep_full_before_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tlast |-> &s_axis_tkeep)
  else $error("partial beat before the last beat of a packet");

  ap_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      write |-> (tail_q - head_q) < level_t'(DEPTH))
  else $error("payload buffer overflow");

  ap_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en |-> level_t'({1'b0, rd_addr} - {1'b0, head_q[ADDR_BITS-1:0]}) % level_t'(DEPTH)
      < (tail_q - head_q))
  else $error("payload buffer read outside the stored beats");

  ap_packets_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !is_older(issue_count, packet_q))
  else $error("payload packet ahead of the issued bursts");

  ap_open_packets :
  assert property (@(posedge clk) disable iff (!rst_n) !is_older(
      packet_q, release_count
  ) |-> (packet_q - release_count) < ptr_t'(OPEN))
  else $error("more packets open than the builder holds");
`endif

endmodule
