// ============================================================================
// hsm_csr_tables.sv : session and instrument table windows
// ============================================================================

module hsm_csr_tables
  import hsm_pkg::*;
#(
    parameter int SESS_WORDS = SESSION_ENTRY_W / APB_DATA_W,
    parameter int INFO_W     = 14
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic            [APB_DATA_W-1:0] wdata,
    input  logic            [APB_DATA_W-1:0] write_mask,
    input  logic                             busy,
    input  logic                             command_write,
    input  logic                             sess_start,
    input  logic                             sess_index_write,
    input  logic            [SESS_WORDS-1:0] sess_data_write,
    input  logic                             sess_flags_write,
    input  logic                             instr_start,
    input  logic                             instr_index_write,
    input  logic                             instr_base_write,
    input  logic                             instr_ref_write,
    input  logic                             instr_info_write,
    input  logic                             instr_legs_write,
    input  logic                             instr_refused,
    input  logic            [           3:0] instr_outcome,
           hsm_table_if.csr                  session_tables   [ NUM_PORTS],
           hsm_table_if.csr                  instr_table,
    output logic                             sess_ack_any,
    output logic                             instr_ack,
    output logic                             instr_error,
    output logic            [ SESSION_W-1:0] sess_index_q,
    output logic            [APB_DATA_W-1:0] sess_data_q      [SESS_WORDS],
    output logic            [           2:0] sess_flags_q,
    output logic            [   INSTR_W-1:0] instr_index_q,
    output logic            [   PRICE_W-1:0] instr_base_q,
    output logic            [   PRICE_W-1:0] instr_ref_q,
    output logic            [    INFO_W-1:0] instr_info_q,
    output logic            [           1:0] instr_links_q,
    output logic            [   INSTR_W-1:0] instr_leg0_q,
    output logic            [   INSTR_W-1:0] instr_leg1_q,
    output logic            [           3:0] instr_status_q
);

  localparam int SESS_TABLE_W = SESSION_ENTRY_W + $bits(session_flags_t);
  localparam int INSTR_TABLE_W = INSTR_ENTRY_W + 1;

  logic                       sess_req_q;
  logic                       sess_write_q;
  logic [LOCAL_SESSION_W-1:0] sess_addr_q;
  logic [   SESS_TABLE_W-1:0] sess_wdata_q;
  logic [      NUM_PORTS-1:0] sess_req_port;
  logic [      NUM_PORTS-1:0] sess_ack;
  logic [   SESS_TABLE_W-1:0] sess_rdata      [NUM_PORTS];
  logic [   SESS_TABLE_W-1:0] sess_wdata;
  logic                       instr_req_q;
  logic                       instr_write_q;
  logic [        INSTR_W-1:0] instr_addr_q;
  logic [  INSTR_TABLE_W-1:0] instr_wdata;
  logic [  INSTR_TABLE_W-1:0] instr_wdata_q;
  logic [  INSTR_TABLE_W-1:0] instr_rdata;
  logic                       instr_read_ack;
  logic                       instr_write_ack;

  // Byte strobes merged over the current contents
  function automatic logic [APB_DATA_W-1:0] merged(logic [APB_DATA_W-1:0] current);
    return (current & ~write_mask) | (wdata & write_mask);
  endfunction

  // Legs at [9:0] and [25:16] of INSTR_LEGS
  function automatic logic [2*INSTR_W-1:0] legs_merged(logic [2*INSTR_W-1:0] current);
    logic [APB_DATA_W-1:0] image;
    logic [APB_DATA_W-1:0] mask;
    image = {6'd0, current[2*INSTR_W-1:INSTR_W], 6'd0, current[INSTR_W-1:0]};
    mask  = {6'd0, {INSTR_W{1'b1}}, 6'd0, {INSTR_W{1'b1}}} & write_mask;
    image = (image & ~mask) | (wdata & mask);
    return {image[16+:INSTR_W], image[INSTR_W-1:0]};
  endfunction

  // ==========================================================================
  // Session table window
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sess_index_q <= '0;
    end else if (sess_index_write) begin
      sess_index_q <= SESSION_W'(merged(APB_DATA_W'(sess_index_q)));
    end
  end

  for (genvar w = 0; w < SESS_WORDS; w++) begin : g_sess_word
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sess_data_q[w] <= '0;
      end else if (busy && sess_ack_any && !sess_write_q) begin
        sess_data_q[w] <= sess_rdata[sess_index_q[SESSION_W-1:LOCAL_SESSION_W]][w*APB_DATA_W+:APB_DATA_W];
      end else if (sess_data_write[w]) begin
        sess_data_q[w] <= merged(sess_data_q[w]);
      end
    end
  end

  // The flags sit above the entry in table order {configured, enabled, killed}
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sess_flags_q <= '0;
    end else if (busy && sess_ack_any && !sess_write_q) begin
      sess_flags_q <= {
        sess_rdata[sess_index_q[SESSION_W-1:LOCAL_SESSION_W]][SESSION_ENTRY_W],
        sess_rdata[sess_index_q[SESSION_W-1:LOCAL_SESSION_W]][SESSION_ENTRY_W+1],
        sess_rdata[sess_index_q[SESSION_W-1:LOCAL_SESSION_W]][SESSION_ENTRY_W+2]
      };
    end else if (sess_flags_write) begin
      sess_flags_q <= 3'(merged(APB_DATA_W'(sess_flags_q)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sess_req_q <= 1'b0;
    end else if (sess_start) begin
      sess_req_q <= 1'b1;
    end else if (sess_ack_any) begin
      sess_req_q <= 1'b0;
    end
  end

  // Request fields load only as a request starts, so the bus to the ports
  // holds between requests while software rewrites the window registers.
  // They are reset because the router follows the flags of the instrument
  // window address every cycle, and the session fields match it.
  always_ff @(posedge clk) begin
    if (sess_start) begin
      sess_write_q <= command_write;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sess_addr_q  <= '0;
      sess_wdata_q <= '0;
    end else if (sess_start) begin
      sess_addr_q  <= sess_index_q[LOCAL_SESSION_W-1:0];
      sess_wdata_q <= sess_wdata;
    end
  end

  assign sess_wdata = {
    sess_flags_q[0],
    sess_flags_q[1],
    sess_flags_q[2],
    sess_data_q[3],
    sess_data_q[2],
    sess_data_q[1],
    sess_data_q[0]
  };

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign sess_req_port[p] = sess_req_q &&
        (sess_index_q[SESSION_W-1:LOCAL_SESSION_W] == PORT_W'(p));
    assign session_tables[p].req = sess_req_port[p];
    assign session_tables[p].write = sess_write_q;
    assign session_tables[p].addr = sess_addr_q;
    assign session_tables[p].wdata = sess_wdata_q;
    assign sess_ack[p] = session_tables[p].ack && session_tables[p].req;
    assign sess_rdata[p] = session_tables[p].rdata;
  end

  assign sess_ack_any = sess_req_q && (sess_ack != '0);

  // ==========================================================================
  // Instrument table window
  // ==========================================================================

  assign instr_read_ack = busy && instr_table.ack && !instr_write_q;
  assign instr_write_ack = busy && instr_table.ack && instr_write_q;

  // A read loads every window register from the entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      instr_index_q <= '0;
      instr_base_q  <= '0;
      instr_ref_q   <= '0;
      instr_info_q  <= '0;
      instr_links_q <= '0;
      instr_leg0_q  <= '0;
      instr_leg1_q  <= '0;
    end else if (instr_read_ack) begin
      {instr_info_q[12], instr_links_q, instr_leg1_q, instr_leg0_q, instr_info_q[13],
       instr_info_q[11:10], instr_ref_q, instr_base_q, instr_info_q[9:2],
       instr_info_q[1:0]} <= instr_rdata;
    end else begin
      if (instr_index_write) begin
        instr_index_q <= INSTR_W'(merged(APB_DATA_W'(instr_index_q)));
      end
      if (instr_base_write) begin
        instr_base_q <= merged(instr_base_q);
      end
      if (instr_ref_write) begin
        instr_ref_q <= merged(instr_ref_q);
      end
      if (instr_info_write) begin
        instr_info_q <= INFO_W'(merged(APB_DATA_W'(instr_info_q)));
      end
      if (instr_legs_write) begin
        {instr_leg1_q, instr_leg0_q} <= legs_merged({instr_leg1_q, instr_leg0_q});
      end
    end
  end

  // Outcome of the last write command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      instr_status_q <= TBL_OK;
    end else if (instr_refused) begin
      instr_status_q <= TBL_RUNNING;
    end else if (instr_write_ack) begin
      instr_status_q <= instr_outcome;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      instr_req_q <= 1'b0;
    end else if (instr_start) begin
      instr_req_q <= 1'b1;
    end else if (instr_table.ack) begin
      instr_req_q <= 1'b0;
    end
  end

  assign instr_wdata = {
    instr_info_q[12],
    2'b00,
    instr_leg1_q,
    instr_leg0_q,
    instr_info_q[13],
    instr_info_q[11:10],
    instr_ref_q,
    instr_base_q,
    instr_info_q[9:2],
    instr_info_q[1:0]
  };

  // Request fields, loaded as the session ones
  always_ff @(posedge clk) begin
    if (instr_start) begin
      instr_write_q <= command_write;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      instr_addr_q  <= '0;
      instr_wdata_q <= '0;
    end else if (instr_start) begin
      instr_addr_q  <= instr_index_q;
      instr_wdata_q <= instr_wdata;
    end
  end

  assign instr_ack = instr_table.ack;
  assign instr_error = instr_table.ack && instr_write_q && (instr_outcome != TBL_OK);
  assign instr_rdata = instr_table.rdata;
  assign instr_table.req = instr_req_q;
  assign instr_table.write = instr_write_q;
  assign instr_table.addr = instr_addr_q;
  assign instr_table.wdata = instr_wdata_q;

endmodule
