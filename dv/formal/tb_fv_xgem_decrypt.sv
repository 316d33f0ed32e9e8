module tb_fv_xgem_decrypt #(
    parameter int unsigned BUILD  = hbl_pkg::HBL_BUILD_RANGE_MIN,
    parameter int unsigned FRAMES = 3000
);

  import hbl_pkg::*;
  import hbl_xgtc_pkg::*;

  localparam hbl_cfg_t Cfg = build_cfg(BUILD);
  localparam int unsigned W = Cfg.width;
  localparam int unsigned BYTES = W / 8;

  // clock, reset, wrapper

  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  hbl_key_slot_t [KEY_SLOTS-1:0] key_slots;
  logic s_tvalid;
  logic [W-1:0] s_tdata;
  logic [BYTES-1:0] s_tkeep;
  logic s_tlast;
  hbl_xgem_tuser_t s_tuser;
  hbl_key_type_e s_key_type;
  hbl_xgem_rx_event_t rx_other;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fv_xgem_decrypt #(
      .BUILD(BUILD)
  ) u_fv (
      .clk       (clk),
      .rst_n     (rst_n),
      .key_slots (key_slots),
      .s_tvalid  (s_tvalid),
      .s_tdata   (s_tdata),
      .s_tkeep   (s_tkeep),
      .s_tlast   (s_tlast),
      .s_tuser   (s_tuser),
      .s_key_type(s_key_type),
      .rx_other  (rx_other)
  );

  function automatic bit chance(int unsigned one_in);
    return $urandom_range(one_in - 1, 0) == 0;
  endfunction

  // what the run reached
  /* verilator lint_off PROCASSINIT */
  int unsigned launches = 0;
  int unsigned held_reads = 0;
  int unsigned decrypted = 0;
  int unsigned dropped = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (rst_n) begin
      launches <= launches + 32'(u_fv.u_dut.u_aes.in_valid);
      held_reads <= held_reads + 32'(u_fv.ref_use_q[u_fv.OUT_STAGE] && !u_fv.u_dut.keystream_valid);
      decrypted <= decrypted + 32'($countones(u_fv.decrypt_events.frame_decrypted));
      dropped <= dropped + 32'(u_fv.decrypt_events.drop_key_reserved ||
          u_fv.decrypt_events.drop_key_invalid || u_fv.decrypt_events.drop_key_type);
    end
  end

  task automatic idle_inputs();
    s_tvalid = 1'b0;
    s_tdata  = 'x;
    s_tkeep  = 'x;
    s_tlast  = 1'bx;
    s_tuser  = 'x;
    rx_other = hbl_xgem_rx_event_t'($urandom());
  endtask

  task automatic change_slots();
    for (int i = 0; i < KEY_SLOTS; i++) begin
      if (chance(6)) begin
        key_slots[i].valid = !chance(4);
        key_slots[i].key   = {$urandom(), $urandom(), $urandom(), $urandom()};
      end
    end
  endtask

  // One frame as the receiver gives it: whole beats, then the first bytes
  // of the last, or a single empty beat. The slots change at any cycle.
  task automatic send_frame();
    int unsigned pli;
    int unsigned beats;
    hbl_xgem_tuser_t user;
    hbl_key_type_e key_type;
    pli = chance(10) ? $urandom_range(900, 0) : $urandom_range(80, 0);
    beats = (pli == 0) ? 1 : (pli + BYTES - 1) / BYTES;
    user = hbl_xgem_tuser_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    user.hdr_word = 16'($urandom_range(33_855, 0));
    key_type = hbl_key_type_e'($urandom_range(3, 0));
    for (int unsigned b = 0; b < beats; b++) begin
      s_tvalid = 1'b1;
      s_tlast = b == beats - 1;
      s_tuser = user;
      s_tuser.errored = user.errored && s_tlast;
      s_key_type = key_type;
      for (int unsigned k = 0; k < BYTES; k++) begin
        s_tkeep[BYTES-1-k]  = b * BYTES + k < pli;
        s_tdata[W-1-8*k-:8] = s_tkeep[BYTES-1-k] ? 8'($urandom()) : 8'd0;
      end
      rx_other = hbl_xgem_rx_event_t'($urandom());
      if (chance(3)) change_slots();
      @(posedge clk);
      #1 idle_inputs();
      while (chance(
          4
      )) begin
        if (chance(3)) change_slots();
        @(posedge clk);
        #1 idle_inputs();
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    idle_inputs();
    for (int i = 0; i < KEY_SLOTS; i++) begin
      key_slots[i].valid = 1'($urandom());
      key_slots[i].key   = {$urandom(), $urandom(), $urandom(), $urandom()};
    end
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int unsigned f = 0; f < FRAMES; f++) begin
      send_frame();
      // a line reset now and then, with frames in flight
      if (chance(400)) begin
        rst_n = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
      end
    end
    repeat (2 * XGEM_DECRYPT_LATENCY) @(posedge clk);
    $display("tb_fv_xgem_decrypt: W = %0d, %0d frames, %0d launches, %0d beats from the held block",
             W, FRAMES, launches, held_reads);
    $display("tb_fv_xgem_decrypt: %0d frames decrypted, %0d dropped", decrypted, dropped);
    if (launches == 0 || held_reads == 0 || decrypted == 0 || dropped == 0) begin
      $fatal(1, "the run did not reach launches, held blocks, decrypted and dropped frames");
    end
    $display("PASS tb_fv_xgem_decrypt");
    $finish;
  end

endmodule
