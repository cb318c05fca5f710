// Malformed-record cover points

module mns_record_error_cover
  import mns_cfg_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_error,
    input mgmt_error_t i_cause
);

  c_bad_opcode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_error && i_cause == MGMT_BAD_OPCODE);
  c_reserved_bits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_error && i_cause == MGMT_RESERVED_BITS);
  c_bad_module :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_error && i_cause == MGMT_BAD_MODULE);
  c_bad_resource :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_error && i_cause == MGMT_BAD_RESOURCE);
  c_bad_length :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_error && i_cause == MGMT_BAD_LENGTH);
  c_bad_index :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_error && i_cause == MGMT_BAD_INDEX);
  c_early_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_error && i_cause == MGMT_EARLY_LAST);
  c_missing_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_error && i_cause == MGMT_MISSING_LAST);
  c_start_in_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_error && i_cause == MGMT_START_IN_RECORD);
  c_missing_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_error && i_cause == MGMT_MISSING_START);
  c_egress_stage :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_error && i_cause == MGMT_EGRESS_STAGE);

endmodule
