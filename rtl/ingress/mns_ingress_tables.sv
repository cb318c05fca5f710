// Ingress configuration tables

module mns_ingress_tables
  import mns_pkg::*;
  import mns_ingress_pkg::*;
#(
    parameter int N_PORTS = 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Rows past the widest ingress row and the bank are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_wr_t                        i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  scrub_req_t                     i_scrub,
    output scrub_rsp_t                     o_scrub,
    // VLAN map lookup, data one cycle after the read
    input  logic                           i_vlan_rd_en,
    input  logic         [      VID_W-1:0] i_vlan_vid,
    output map_row_t                       o_vlan_row,
    output logic                           o_vlan_double,
    // Flop tables
    output vni_row_t     [VNI_ENTRIES-1:0] o_vni_map,
    output map_row_t     [    N_PORTS-1:0] o_port_default,
    output logic         [  N_MODULES-1:0] o_module_enable,
    output logic                           o_reserved_enable,
    output logic         [           15:0] o_reserved_port,
    // Policer row writes
    output logic                           o_policer_write,
    output module_id_t                     o_policer_module,
    output policer_row_t                   o_policer_row,
    output ecc_ev_t                        o_ecc,
    output logic                           o_init_done
);

  localparam int CFG_ROW_W = POLICER_ROW_W;
  localparam int VNI_INDEX_W = $clog2(VNI_ENTRIES);
  localparam int PORT_INDEX_W = N_PORTS > 1 ? $clog2(N_PORTS) : 1;

  typedef logic [PORT_INDEX_W-1:0] port_index_t;

  logic                            cfg_valid_r;
  cfg_res_t                        cfg_res_r;
  module_id_t                      cfg_module_r;
  logic          [CFG_INDEX_W-1:0] cfg_index_r;
  logic                            cfg_single_r;
  logic                            cfg_double_r;
  logic          [  CFG_ROW_W-1:0] cfg_data_r;

  logic                            init_done;

  logic                            module_ok;
  logic                            vlan_write;
  logic                            vni_write;
  logic                            default_write;
  logic                            enable_write;
  logic                            reserved_write;
  map_row_t                        map_row;
  // The reserved bit of a VNI row is not stored
  /* verilator lint_off UNUSEDSIGNAL */
  vni_row_t                        vni_row;
  /* verilator lint_on UNUSEDSIGNAL */

  logic          [  MAP_ROW_W-1:0] ram_rd_data;
  logic                            ram_single;
  logic                            ram_double;

  logic                            rd_valid_r;

  // Map rows are corrected in place, their data is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  scrub_req_t                      scrub_r;
  logic          [  MAP_ROW_W-1:0] scrub_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            scrub_valid;
  logic                            scrub_single;
  logic                            scrub_double;
  scrub_rsp_t                      scrub_answer_r;
  logic          [      VID_W-1:0] rd_vid_r;
  ecc_ev_t                         ecc_r;

  logic          [VNI_ENTRIES-1:0] vni_valid_r;
  logic          [      VNI_W-1:0] vni_value_r     [VNI_ENTRIES];
  module_id_t                      vni_module_r    [VNI_ENTRIES];
  vni_row_t      [VNI_ENTRIES-1:0] vni_map;
  map_row_t      [    N_PORTS-1:0] port_default_r;
  logic          [  N_MODULES-1:0] module_enable_r;
  // Only the enable and port of the reserved row are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reserved_row_t                   reserved_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the configuration bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_valid_r <= 1'b0;
    end else begin
      cfg_valid_r <= i_cfg.valid && !i_cfg.egress;
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_res_r    <= i_cfg.res;
    cfg_module_r <= i_cfg.module_id;
    cfg_index_r  <= i_cfg.index;
    cfg_single_r <= i_cfg.inject_single;
    cfg_double_r <= i_cfg.inject_double;
    cfg_data_r   <= i_cfg.data[CFG_ROW_W-1:0];
  end

  // Decode row writes
  assign module_ok = cfg_module_r <= module_id_t'(OPERATOR_MODULE);

  always_comb begin
    vlan_write      = 1'b0;
    vni_write       = 1'b0;
    default_write   = 1'b0;
    enable_write    = 1'b0;
    reserved_write  = 1'b0;
    o_policer_write = 1'b0;
    if (cfg_valid_r && init_done) begin
      vlan_write      = cfg_res_r == RES_VLAN_MAP && cfg_index_r < CFG_INDEX_W'(VLAN_ROWS);
      vni_write       = cfg_res_r == RES_VNI_MAP && cfg_index_r < CFG_INDEX_W'(VNI_ENTRIES);
      default_write   = cfg_res_r == RES_PORT_DEFAULT && cfg_index_r < CFG_INDEX_W'(N_PORTS);
      enable_write    = cfg_res_r == RES_MODULE_ENABLE && module_ok;
      reserved_write  = cfg_res_r == RES_RESERVED_PORT;
      o_policer_write = cfg_res_r == RES_POLICER && module_ok;
    end
  end

  // Store a row naming a module past the operator as invalid
  always_comb begin
    map_row = cfg_data_r[MAP_ROW_W-1:0];
    if (map_row.module_id > module_id_t'(OPERATOR_MODULE)) begin
      map_row.valid = 1'b0;
    end
    vni_row = cfg_data_r[VNI_ROW_W-1:0];
    if (vni_row.module_id > module_id_t'(OPERATOR_MODULE)) begin
      vni_row.valid = 1'b0;
    end
  end

  // Register scrub requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_r <= '0;
    end else begin
      scrub_r <= i_scrub;
    end
  end

  // VLAN map RAM, swept with zero rows after reset
  mns_ecc_ram #(
      .DEPTH (VLAN_ROWS),
      .DATA_W(MAP_ROW_W)
  ) u_vlan_ram (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_en           (vlan_write),
      .i_wr_addr         (cfg_index_r[VID_W-1:0]),
      .i_wr_data         (map_row),
      .i_wr_inject_single(cfg_single_r),
      .i_wr_inject_double(cfg_double_r),
      .i_rd_en           (i_vlan_rd_en),
      .i_rd_addr         (i_vlan_vid),
      .o_rd_data         (ram_rd_data),
      .o_rd_single       (ram_single),
      .o_rd_double       (ram_double),
      .i_scrub_en        (scrub_r.valid && !scrub_r.egress && scrub_r.ram_class == SCRUB_VLAN_MAP),
      .i_scrub_addr      (scrub_r.row[VID_W-1:0]),
      .o_scrub_valid     (scrub_valid),
      .o_scrub_single    (scrub_single),
      .o_scrub_double    (scrub_double),
      .o_scrub_data      (scrub_data),
      .o_init_done       (init_done)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_answer_r <= '0;
    end else begin
      scrub_answer_r.valid      <= scrub_valid;
      scrub_answer_r.single_bit <= scrub_single;
      scrub_answer_r.double_bit <= scrub_double;
    end
  end

  assign o_scrub = scrub_answer_r;

  assign o_vlan_row    = ram_rd_data;
  assign o_vlan_double = ram_double;

  // Report errors of each lookup
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= i_vlan_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_vlan_rd_en) begin
      rd_vid_r <= i_vlan_vid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_r <= '0;
    end else begin
      ecc_r            <= '0;
      ecc_r.single_bit <= rd_valid_r && ram_single;
      ecc_r.double_bit <= rd_valid_r && ram_double;
      ecc_r.ram        <= RAM_ID_VLAN_MAP;
      ecc_r.row        <= CFG_INDEX_W'(rd_vid_r);
    end
  end

  // Flop tables
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vni_valid_r <= '0;
    end else if (vni_write) begin
      vni_valid_r[cfg_index_r[VNI_INDEX_W-1:0]] <= vni_row.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (vni_write) begin
      vni_value_r[cfg_index_r[VNI_INDEX_W-1:0]]  <= vni_row.vni;
      vni_module_r[cfg_index_r[VNI_INDEX_W-1:0]] <= vni_row.module_id;
    end
  end

  for (genvar entry = 0; entry < VNI_ENTRIES; entry++) begin : g_vni_row
    assign vni_map[entry].vni       = vni_value_r[entry];
    assign vni_map[entry].reserved  = 1'b0;
    assign vni_map[entry].module_id = vni_module_r[entry];
    assign vni_map[entry].valid     = vni_valid_r[entry];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_default_r <= '0;
      module_enable_r <= '0;
      reserved_r <= '0;
    end else begin
      if (default_write) begin
        port_default_r[N_PORTS>1?port_index_t'(cfg_index_r) : '0] <= map_row;
      end
      if (enable_write) begin
        module_enable_r[module_index_t'(cfg_module_r)] <= cfg_data_r[0];
      end
      if (reserved_write) begin
        reserved_r <= cfg_data_r[RESERVED_ROW_W-1:0];
      end
    end
  end

  assign o_vni_map         = vni_map;
  assign o_port_default    = port_default_r;
  assign o_module_enable   = module_enable_r;
  assign o_reserved_enable = reserved_r.enable;
  assign o_reserved_port   = reserved_r.port;
  assign o_policer_module  = cfg_module_r;
  assign o_policer_row     = cfg_data_r;
  assign o_ecc             = ecc_r;
  assign o_init_done       = init_done;

`ifndef SYNTHESIS
  a_no_lookup_during_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vlan_rd_en |-> init_done);
  a_no_write_during_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cfg_valid_r && !init_done |-> cfg_res_r != RES_VLAN_MAP);
  a_one_ecc_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ecc_r.single_bit && ecc_r.double_bit));
`endif

endmodule
