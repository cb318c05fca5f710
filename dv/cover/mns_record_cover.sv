// Management record cover points

module mns_record_cover
  import mns_pkg::*;
  import mns_cfg_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_take,
    input record_header_t i_header
);

  logic write;

  assign write = i_take && i_header.opcode == OP_WRITE;

  // Opcodes
  c_record_write : cover property (@(posedge i_clk) disable iff (!i_rst_n) write);
  c_record_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_take && i_header.opcode == OP_COMMIT);
  c_record_drop_on :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_take && i_header.opcode == OP_DROP_ON);
  c_record_drop_off :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_take && i_header.opcode == OP_DROP_OFF);
  c_record_sync :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_take && i_header.opcode == OP_SYNC);

  // Resources written
  c_write_vlan_map :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_VLAN_MAP);
  c_write_vni_map :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_VNI_MAP);
  c_write_port_default :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_PORT_DEFAULT);
  c_write_module_enable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_MODULE_ENABLE);
  c_write_reserved_port :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_RESERVED_PORT);
  c_write_policer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_POLICER);
  c_write_buffer_quota :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_BUFFER_QUOTA);
  c_write_dwrr_quantum :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_DWRR_QUANTUM);
  c_write_parse_state :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_PARSE_STATE);
  c_write_parse_transition :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_PARSE_TRANS);
  c_write_key_extract :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_KEY_EXTRACT);
  c_write_key_mask :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_KEY_MASK);
  c_write_segment :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_SEGMENT);
  c_write_vliw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_VLIW);
  c_write_exact_bucket :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_EXACT_BUCKET);
  c_write_stash :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_STASH);
  c_write_ternary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_TERNARY);
  c_write_action :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_ACTION);
  c_write_stateful :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_STATEFUL);
  c_write_deparse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) write && i_header.res == RES_DEPARSE);

endmodule
