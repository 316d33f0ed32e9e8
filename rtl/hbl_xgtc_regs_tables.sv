module hbl_xgtc_regs_tables #(
    parameter hbl_pkg::hbl_cfg_t Cfg = hbl_pkg::HBL_CFG_XGSPON_W64
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                write_strobe,
    input  hbl_xgtc_regs_pkg::word_t                            word,
    input  hbl_xgtc_regs_pkg::data_t                            wdata,
    output hbl_xgtc_regs_pkg::data_t                            rdata,
    output hbl_xgtc_pkg::hbl_alloc_entry_t [ Cfg.alloc_ids-1:0] alloc_table,
    output hbl_xgtc_pkg::hbl_port_entry_t  [Cfg.xgem_ports-1:0] port_table
);

  import hbl_xgtc_regs_pkg::*;

  localparam int unsigned ALLOCS = Cfg.alloc_ids;
  localparam int unsigned PORTS = Cfg.xgem_ports;
  localparam int unsigned ALLOC_SELECT_BITS = $clog2(ALLOCS);
  localparam int unsigned PORT_SELECT_BITS = $clog2(PORTS);

  // window decode

  logic                         alloc_hit;
  logic                         port_hit;
  logic [ALLOC_SELECT_BITS-1:0] alloc_index;
  logic [ PORT_SELECT_BITS-1:0] port_index;

  assign alloc_hit   = in_window(word, REG_ALLOC_BASE, ALLOCS);
  assign port_hit    = in_window(word, REG_PORT_BASE, PORTS);
  assign alloc_index = ALLOC_SELECT_BITS'(word - word_of(REG_ALLOC_BASE));
  assign port_index  = PORT_SELECT_BITS'(word - word_of(REG_PORT_BASE));

  // entries

  // one register holds a whole entry, so a lookup never sees half of a write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_table <= '0;
      port_table  <= '0;
    end else if (write_strobe) begin
      if (alloc_hit) begin
        alloc_table[alloc_index].valid        <= wdata[ENTRY_VALID_BIT];
        alloc_table[alloc_index].alloc_id     <= wdata[hbl_xgtc_pkg::ALLOC_ID_BITS-1:0];
        alloc_table[alloc_index].random_delay <= wdata[ALLOC_RANDOM_DELAY_BIT];
      end
      if (port_hit) begin
        port_table[port_index].valid <= wdata[ENTRY_VALID_BIT];
        port_table[port_index].port_id <= wdata[hbl_xgtc_pkg::PORT_ID_BITS-1:0];
        port_table[port_index].omci <= wdata[PORT_OMCI_BIT];
        port_table[port_index].key_type <=
            hbl_xgtc_pkg::hbl_key_type_e'(wdata[PORT_KEY_TYPE_LSB+:KEY_TYPE_BITS]);
      end
    end
  end

  // read back

  always_comb begin
    rdata = '0;
    if (alloc_hit) begin
      rdata[ENTRY_VALID_BIT]                 = alloc_table[alloc_index].valid;
      rdata[hbl_xgtc_pkg::ALLOC_ID_BITS-1:0] = alloc_table[alloc_index].alloc_id;
      rdata[ALLOC_RANDOM_DELAY_BIT]          = alloc_table[alloc_index].random_delay;
    end
    if (port_hit) begin
      rdata[ENTRY_VALID_BIT]  = port_table[port_index].valid;
      rdata[hbl_xgtc_pkg::PORT_ID_BITS-1:0] = port_table[port_index].port_id;
      rdata[PORT_OMCI_BIT]    = port_table[port_index].omci;
      rdata[PORT_KEY_TYPE_LSB+:KEY_TYPE_BITS] = port_table[port_index].key_type;
    end
  end

`ifndef SYNTHESIS
  ap_one_window :
  assert property (@(posedge clk) disable iff (!rst_n) write_strobe |-> !(alloc_hit && port_hit))
  else $error("an address decoded into both tables");
`endif

endmodule
