// AXI4-Lite register block

module mns_cfg_regs
  import mns_pkg::*;
  import mns_cfg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    // Control
    output logic                         o_mgmt_pause,
    output logic                         o_inject_armed,
    output logic [                  7:0] o_inject_res,
    output logic [          STAGE_W-1:0] o_inject_stage,
    output logic                         o_inject_egress,
    output logic                         o_inject_single,
    output logic                         o_inject_double,
    input  logic                         i_inject_used,
    output logic [BANK_HOLD_LIMIT_W-1:0] o_hold_limit,

    // Scrubber registers
    output logic                   o_write_go,
    output logic [AXIL_ADDR_W-1:2] o_write_addr,
    output logic [AXIL_DATA_W-1:0] o_write_data,
    output logic [AXIL_STRB_W-1:0] o_write_strb,
    output logic [AXIL_ADDR_W-1:2] o_read_addr,
    input  logic [AXIL_DATA_W-1:0] i_scrub_value,

    // Status
    input logic                            i_init_done,
    input logic                            i_busy,
    input logic        [    N_MODULES-1:0] i_active_bank,
    input logic        [    N_MODULES-1:0] i_drop_mode,
    input logic        [    N_MODULES-1:0] i_commit_pending,
    input logic        [             31:0] i_sync_count,
    input logic        [             31:0] i_mgmt_error_count,
    input logic        [RECORD_WORD_W-1:0] i_mgmt_error_header,
    input mgmt_error_t                     i_mgmt_error_cause,
    input cell_count_t                     i_buffer_free_cells,
    input cell_count_t                     i_buffer_reserved_cells,
    input cell_count_t                     i_buffer_held_cells,

    // Interrupts and ECC
    input  logic     [    N_IRQ-1:0] i_irq_status,
    input  logic     [    N_IRQ-1:0] i_irq_enable,
    input  logic     [N_MODULES-1:0] i_commit_done_flags,
    input  logic     [N_MODULES-1:0] i_ecc_double_flags,
    input  logic     [         31:0] i_ecc_corrected_count,
    input  ecc_log_t                 i_ecc_log,
    output logic     [    N_IRQ-1:0] o_irq_status_clear,
    output logic                     o_irq_enable_write,
    output logic     [    N_IRQ-1:0] o_irq_enable_data,
    output logic     [N_MODULES-1:0] o_commit_done_clear,
    output logic     [N_MODULES-1:0] o_ecc_double_clear,

    // Counters
    output logic                             o_counter_read_valid,
    output module_id_t                       o_counter_read_module,
    output logic       [COUNTER_INDEX_W-1:0] o_counter_read_index,
    input  logic       [      COUNTER_W-1:0] i_counter_read_data
);

  localparam int MODULE_FIELD_W = AXIL_ADDR_W - COUNTER_MODULE_SHIFT;

  typedef logic [AXIL_DATA_W-1:0] word_t;

  // Module flags as a low and a high register, padded with zeros
  typedef logic [2*AXIL_DATA_W-1:0] flag_pair_t;

  if (N_MODULES > 2 * AXIL_DATA_W) begin : g_bad_modules
    $error("mns_cfg_regs holds at most 64 module flags");
  end

  // Write channel holding registers
  logic                                aw_full_r;
  logic        [      AXIL_ADDR_W-1:2] aw_addr_r;
  logic                                w_full_r;
  word_t                               w_data_r;
  logic        [      AXIL_STRB_W-1:0] w_strb_r;
  logic                                write_go;
  word_t                               write_mask;
  word_t                               write_bits;
  logic                                write_known;
  logic                                bvalid_r;
  axil_resp_t                          bresp_r;

  // Read pipeline
  logic                                read_busy_r;
  logic                                decode_valid_r;
  logic        [      AXIL_ADDR_W-1:2] decode_addr_r;
  logic                                fetch_valid_r;
  logic                                fetch_counter_r;
  logic                                fetch_high_r;
  word_t                               fetch_value_r;
  axil_resp_t                          fetch_resp_r;
  word_t                               register_value;
  logic                                register_known;
  logic                                counter_hit;
  logic                                rvalid_r;
  word_t                               rdata_r;
  axil_resp_t                          rresp_r;
  word_t                               counter_high_r;

  // Control registers
  logic                                mgmt_pause_r;
  logic                                inject_armed_r;
  logic        [                  7:0] inject_res_r;
  logic        [          STAGE_W-1:0] inject_stage_r;
  logic                                inject_egress_r;
  logic        [BANK_HOLD_LIMIT_W-1:0] hold_limit_r;
  logic                                inject_single_r;
  logic                                inject_double_r;
  word_t                               inject_word;
  cell_count_t                         buffer_free_r;
  cell_count_t                         buffer_reserved_r;
  cell_count_t                         buffer_held_r;

  // Module flag registers
  flag_pair_t                          commit_done_pair;
  flag_pair_t                          ecc_double_pair;
  flag_pair_t                          active_bank_pair;
  flag_pair_t                          drop_mode_pair;
  flag_pair_t                          commit_pending_pair;

  // Accesses are whole words, so the byte offset is ignored
  logic                                unused_byte_offset;
  assign unused_byte_offset = ^{i_axil_awaddr[1:0], i_axil_araddr[1:0]};

  // Decode counter addresses
  function automatic logic counter_address(logic [AXIL_ADDR_W-1:COUNTER_INDEX_SHIFT] addr);
    logic [MODULE_FIELD_W-1:0] module_field;
    logic [MODULE_FIELD_W-1:0] first_module_field;
    module_field = addr[AXIL_ADDR_W-1:COUNTER_MODULE_SHIFT];
    first_module_field = REG_COUNTER_BASE[AXIL_ADDR_W-1:COUNTER_MODULE_SHIFT];
    return module_field >= first_module_field &&
        module_field <= first_module_field + MODULE_FIELD_W'(OPERATOR_MODULE) &&
        addr[COUNTER_MODULE_SHIFT-1:COUNTER_INDEX_SHIFT] < COUNTER_INDEX_W'(N_COUNTERS);
  endfunction

  // Accept write address and data independently
  assign o_axil_awready = i_rst_n && !aw_full_r;
  assign o_axil_wready  = i_rst_n && !w_full_r;
  assign write_go       = aw_full_r && w_full_r && !bvalid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= AXIL_OKAY;
    end else begin
      if (i_axil_awvalid && o_axil_awready) begin
        aw_full_r <= 1'b1;
      end else if (write_go) begin
        aw_full_r <= 1'b0;
      end

      if (i_axil_wvalid && o_axil_wready) begin
        w_full_r <= 1'b1;
      end else if (write_go) begin
        w_full_r <= 1'b0;
      end

      if (write_go) begin
        bvalid_r <= 1'b1;
        bresp_r  <= write_known ? AXIL_OKAY : AXIL_SLVERR;
      end else if (i_axil_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axil_awvalid && o_axil_awready) begin
      aw_addr_r <= i_axil_awaddr[AXIL_ADDR_W-1:2];
    end
    if (i_axil_wvalid && o_axil_wready) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
  end

  // Expand byte strobes
  for (genvar lane = 0; lane < AXIL_STRB_W; lane++) begin : g_strobe
    assign write_mask[lane*8+:8] = {8{w_strb_r[lane]}};
  end

  assign write_bits = w_data_r & write_mask;

  // Decode a write into register updates and clear strobes
  always_comb begin
    o_irq_status_clear  = '0;
    o_irq_enable_write  = 1'b0;
    o_irq_enable_data   = (i_irq_enable & ~write_mask[N_IRQ-1:0]) | write_bits[N_IRQ-1:0];
    o_commit_done_clear = '0;
    o_ecc_double_clear  = '0;
    write_known         = 1'b1;
    case ({
      aw_addr_r, 2'b00
    })
      REG_ID, REG_VERSION, REG_STATUS, REG_ECC_CORRECTED, REG_ECC_LOG, REG_MGMT_ERROR_COUNT,
      REG_MGMT_ERROR_HEADER_LO, REG_MGMT_ERROR_HEADER_HI, REG_MGMT_ERROR_CAUSE, REG_SYNC_COUNT,
      REG_BUFFER_FREE, REG_BUFFER_RESERVED, REG_BUFFER_HELD, REG_ACTIVE_BANK_LO,
      REG_ACTIVE_BANK_HI, REG_DROP_MODE_LO, REG_DROP_MODE_HI, REG_COMMIT_PENDING_LO,
      REG_COMMIT_PENDING_HI, REG_CONTROL, REG_ERR_INJECT, REG_BANK_HOLD_LIMIT: begin
      end
      REG_IRQ_STATUS: begin
        o_irq_status_clear = write_go ? write_bits[N_IRQ-1:0] : '0;
      end
      REG_IRQ_ENABLE: begin
        o_irq_enable_write = write_go;
      end
      REG_COMMIT_DONE_LO: begin
        o_commit_done_clear = write_go ? N_MODULES'(write_bits) : '0;
      end
      REG_COMMIT_DONE_HI: begin
        o_commit_done_clear = write_go ? N_MODULES'({write_bits, word_t'(0)}) : '0;
      end
      REG_ECC_DOUBLE_LO: begin
        o_ecc_double_clear = write_go ? N_MODULES'(write_bits) : '0;
      end
      REG_ECC_DOUBLE_HI: begin
        o_ecc_double_clear = write_go ? N_MODULES'({write_bits, word_t'(0)}) : '0;
      end
      default: begin
        write_known = counter_address(aw_addr_r[AXIL_ADDR_W-1:COUNTER_INDEX_SHIFT]) ||
            scrub_address(aw_addr_r);
      end
    endcase
  end

  // Control and injection registers
  assign inject_word = {
    inject_armed_r,
    13'b0,
    inject_double_r,
    inject_single_r,
    4'b0,
    inject_egress_r,
    inject_stage_r,
    inject_res_r
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mgmt_pause_r    <= 1'b0;
      inject_armed_r  <= 1'b0;
      inject_res_r    <= '0;
      inject_stage_r  <= '0;
      inject_egress_r <= 1'b0;
      inject_single_r <= 1'b0;
      inject_double_r <= 1'b0;
      hold_limit_r    <= BANK_HOLD_LIMIT_W'(BANK_HOLD_LIMIT_RESET);
    end else begin
      if (write_go && {aw_addr_r, 2'b00} == REG_BANK_HOLD_LIMIT) begin
        hold_limit_r <= (hold_limit_r & ~write_mask[BANK_HOLD_LIMIT_W-1:0]) |
            write_bits[BANK_HOLD_LIMIT_W-1:0];
      end

      if (write_go && {aw_addr_r, 2'b00} == REG_CONTROL && w_strb_r[0]) begin
        mgmt_pause_r <= w_data_r[CONTROL_MGMT_PAUSE];
      end

      // An arming write wins over a disarm by a record in the same cycle
      if (write_go && {aw_addr_r, 2'b00} == REG_ERR_INJECT) begin
        if (w_strb_r[0]) begin
          inject_res_r <= w_data_r[INJECT_RES_LSB+:8];
        end
        if (w_strb_r[1]) begin
          inject_stage_r  <= w_data_r[INJECT_STAGE_LSB+:STAGE_W];
          inject_egress_r <= w_data_r[INJECT_EGRESS];
        end
        if (w_strb_r[2]) begin
          inject_single_r <= w_data_r[INJECT_SINGLE];
          inject_double_r <= w_data_r[INJECT_DOUBLE];
        end
        if (w_strb_r[3]) begin
          inject_armed_r <= w_data_r[INJECT_ARM];
        end else if (i_inject_used) begin
          inject_armed_r <= 1'b0;
        end
      end else if (i_inject_used) begin
        inject_armed_r <= 1'b0;
      end
    end
  end

  // Sample buffer occupancy
  always_ff @(posedge i_clk) begin
    buffer_free_r     <= i_buffer_free_cells;
    buffer_reserved_r <= i_buffer_reserved_cells;
    buffer_held_r     <= i_buffer_held_cells;
  end

  // Read address
  assign o_axil_arready = i_rst_n && !read_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_busy_r    <= 1'b0;
      decode_valid_r <= 1'b0;
      fetch_valid_r  <= 1'b0;
      rvalid_r       <= 1'b0;
      rresp_r        <= AXIL_OKAY;
    end else begin
      if (i_axil_arvalid && o_axil_arready) begin
        read_busy_r <= 1'b1;
      end else if (rvalid_r && i_axil_rready) begin
        read_busy_r <= 1'b0;
      end

      decode_valid_r <= i_axil_arvalid && o_axil_arready;
      fetch_valid_r  <= decode_valid_r;

      if (fetch_valid_r) begin
        rvalid_r <= 1'b1;
        rresp_r  <= fetch_resp_r;
      end else if (i_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axil_arvalid && o_axil_arready) begin
      decode_addr_r <= i_axil_araddr[AXIL_ADDR_W-1:2];
    end
  end

  // Pad the module flags to two registers
  assign commit_done_pair    = flag_pair_t'(i_commit_done_flags);
  assign ecc_double_pair     = flag_pair_t'(i_ecc_double_flags);
  assign active_bank_pair    = flag_pair_t'(i_active_bank);
  assign drop_mode_pair      = flag_pair_t'(i_drop_mode);
  assign commit_pending_pair = flag_pair_t'(i_commit_pending);

  // Select a register value
  always_comb begin
    register_value = '0;
    register_known = 1'b1;
    case ({
      decode_addr_r, 2'b00
    })
      REG_ID:                   register_value = ID_VALUE;
      REG_VERSION:              register_value = VERSION_VALUE;
      REG_CONTROL:              register_value[CONTROL_MGMT_PAUSE] = mgmt_pause_r;
      REG_STATUS: begin
        register_value[STATUS_INIT_DONE] = i_init_done;
        register_value[STATUS_BUSY]      = i_busy;
      end
      REG_IRQ_STATUS:           register_value = word_t'(i_irq_status);
      REG_IRQ_ENABLE:           register_value = word_t'(i_irq_enable);
      REG_COMMIT_DONE_LO:       register_value = commit_done_pair[AXIL_DATA_W-1:0];
      REG_COMMIT_DONE_HI:       register_value = commit_done_pair[2*AXIL_DATA_W-1:AXIL_DATA_W];
      REG_ECC_DOUBLE_LO:        register_value = ecc_double_pair[AXIL_DATA_W-1:0];
      REG_ECC_DOUBLE_HI:        register_value = ecc_double_pair[2*AXIL_DATA_W-1:AXIL_DATA_W];
      REG_ECC_CORRECTED:        register_value = i_ecc_corrected_count;
      REG_ECC_LOG:              register_value = i_ecc_log;
      REG_ERR_INJECT:           register_value = inject_word;
      REG_BANK_HOLD_LIMIT:      register_value = word_t'(hold_limit_r);
      REG_MGMT_ERROR_COUNT:     register_value = i_mgmt_error_count;
      REG_MGMT_ERROR_HEADER_LO: register_value = i_mgmt_error_header[AXIL_DATA_W-1:0];
      REG_MGMT_ERROR_HEADER_HI: register_value = i_mgmt_error_header[RECORD_WORD_W-1:AXIL_DATA_W];
      REG_MGMT_ERROR_CAUSE:     register_value = word_t'(i_mgmt_error_cause);
      REG_SYNC_COUNT:           register_value = i_sync_count;
      REG_BUFFER_FREE:          register_value = word_t'(buffer_free_r);
      REG_BUFFER_RESERVED:      register_value = word_t'(buffer_reserved_r);
      REG_BUFFER_HELD:          register_value = word_t'(buffer_held_r);
      REG_ACTIVE_BANK_LO:       register_value = active_bank_pair[AXIL_DATA_W-1:0];
      REG_ACTIVE_BANK_HI:       register_value = active_bank_pair[2*AXIL_DATA_W-1:AXIL_DATA_W];
      REG_DROP_MODE_LO:         register_value = drop_mode_pair[AXIL_DATA_W-1:0];
      REG_DROP_MODE_HI:         register_value = drop_mode_pair[2*AXIL_DATA_W-1:AXIL_DATA_W];
      REG_COMMIT_PENDING_LO:    register_value = commit_pending_pair[AXIL_DATA_W-1:0];
      REG_COMMIT_PENDING_HI:    register_value = commit_pending_pair[2*AXIL_DATA_W-1:AXIL_DATA_W];
      default: begin
        register_value = i_scrub_value;
        register_known = scrub_address(decode_addr_r);
      end
    endcase
  end

  // Start a counter read
  assign counter_hit = counter_address(decode_addr_r[AXIL_ADDR_W-1:COUNTER_INDEX_SHIFT]);
  assign o_counter_read_valid = decode_valid_r && counter_hit;
  assign o_counter_read_module = module_id_t'(decode_addr_r[AXIL_ADDR_W-1:COUNTER_MODULE_SHIFT] -
                                              REG_COUNTER_BASE[AXIL_ADDR_W-1:COUNTER_MODULE_SHIFT]);
  assign o_counter_read_index = decode_addr_r[COUNTER_MODULE_SHIFT-1:COUNTER_INDEX_SHIFT];

  always_ff @(posedge i_clk) begin
    if (decode_valid_r) begin
      fetch_counter_r <= counter_hit;
      fetch_high_r    <= decode_addr_r[2];
      fetch_value_r   <= register_value;
      fetch_resp_r    <= register_known || counter_hit ? AXIL_OKAY : AXIL_SLVERR;
    end
  end

  // Return data, latching the high half on a low-word counter read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_high_r <= '0;
    end else if (fetch_valid_r && fetch_counter_r && !fetch_high_r) begin
      counter_high_r <= i_counter_read_data[COUNTER_W-1:AXIL_DATA_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_valid_r) begin
      if (!fetch_counter_r) begin
        rdata_r <= fetch_value_r;
      end else if (fetch_high_r) begin
        rdata_r <= counter_high_r;
      end else begin
        rdata_r <= i_counter_read_data[AXIL_DATA_W-1:0];
      end
    end
  end

  // Gate the response valids with the reset, so the master takes no
  // response on the first reset edge
  assign o_axil_bvalid   = i_rst_n && bvalid_r;
  assign o_axil_bresp    = bresp_r;
  assign o_axil_rvalid   = i_rst_n && rvalid_r;
  assign o_axil_rdata    = rdata_r;
  assign o_axil_rresp    = rresp_r;
  assign o_mgmt_pause    = mgmt_pause_r;
  assign o_inject_armed  = inject_armed_r;
  assign o_inject_res    = inject_res_r;
  assign o_inject_stage  = inject_stage_r;
  assign o_inject_egress = inject_egress_r;
  assign o_hold_limit    = hold_limit_r;
  assign o_inject_single = inject_single_r;
  assign o_inject_double = inject_double_r;
  assign o_write_go      = write_go;
  assign o_write_addr    = aw_addr_r;
  assign o_write_data    = w_data_r;
  assign o_write_strb    = w_strb_r;
  assign o_read_addr     = decode_addr_r;

`ifndef SYNTHESIS
  a_bvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));
  a_rvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ));
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (decode_valid_r || fetch_valid_r || o_axil_rvalid) |-> !o_axil_arready);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_axil_awready && !o_axil_wready && !o_axil_arready);
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_awvalid && !o_axil_awready |=> i_axil_awvalid);
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_arvalid && !o_axil_arready |=> i_axil_arvalid);
`endif

endmodule
