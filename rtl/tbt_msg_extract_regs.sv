// Host window of the message extractor: datagram layout, templates and counters
module tbt_msg_extract_regs
  import tbt_pkg::*;
  import tbt_msg_extract_pkg::*;
#(
    parameter int unsigned NUM_TEMPLATES = tbt_pkg::NUM_TEMPLATES,
    parameter int unsigned NUM_COUNTERS  = 7
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  tbt_host_req_t                                  host_req,
    output tbt_host_rsp_t                                  host_rsp,
    output tbt_extract_cfg_t                               cfg,
    output tbt_template_t         [NUM_TEMPLATES-1:0]      templates,
    output logic                  [NUM_TEMPLATES-1:0]      template_ok,
    output tbt_template_derived_t [NUM_TEMPLATES-1:0]      template_derived,
    output logic                  [NUM_TEMPLATES-1:0]      template_qualify,
    input  logic                  [ NUM_COUNTERS-1:0][2:0] count_add
);

  localparam logic [15:0] REG_HEADER_LEN = 16'h0000;
  localparam logic [15:0] REG_SEQ_FIELD = 16'h0004;
  localparam logic [15:0] REG_MSG_FIELDS = 16'h0008;
  localparam logic [15:0] REG_TPL_STAGE = 16'h0010;
  localparam logic [15:0] REG_TPL_COMMIT = 16'h0020;
  localparam logic [15:0] REG_COUNT_BASE = 16'h0040;
  localparam logic [15:0] REG_TPL_BASE = 16'h0100;
  localparam int unsigned TEMPLATE_IDX_W = (NUM_TEMPLATES > 1) ? $clog2(NUM_TEMPLATES) : 1;

  localparam logic [31:0] SEQ_FIELD_RESET = 32'h0000_1400;
  localparam logic [31:0] MSG_FIELDS_RESET = 32'h0002_0300;

  typedef struct packed {
    logic          parity;
    tbt_template_t entry;
  } template_word_t;

  logic [7:0] header_len_q;
  logic [12:0] seq_field_q;
  logic [21:0] msg_fields_q;
  logic [3:0][31:0] stage_q;
  template_word_t [NUM_TEMPLATES-1:0] template_q;
  tbt_template_derived_t [NUM_TEMPLATES-1:0] ends_q;
  tbt_template_derived_t stage_ends;
  logic [NUM_TEMPLATES-1:0] qualify_q;
  logic [NUM_COUNTERS-1:0][31:0] count_q;

  logic host_done_q;
  logic [31:0] host_rdata_q;
  logic host_error_q;
  logic host_access;
  logic host_write;
  logic [31:0] read_data;
  logic read_error;
  logic [15:0] stage_offset;
  logic [15:0] count_offset;
  logic [15:0] template_offset;
  template_word_t read_template;

  assign host_access = host_req.valid && !host_done_q;
  assign host_write = host_access && host_req.write;
  assign stage_offset = host_req.addr - REG_TPL_STAGE;
  assign count_offset = host_req.addr - REG_COUNT_BASE;
  assign template_offset = host_req.addr - REG_TPL_BASE;

  // Datagram layout and staging
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_len_q <= '0;
      seq_field_q <= SEQ_FIELD_RESET[12:0];
      msg_fields_q <= MSG_FIELDS_RESET[21:0];
      stage_q <= '0;
    end else if (host_write) begin
      if (host_req.addr == REG_HEADER_LEN) begin
        header_len_q <= host_req.wdata[7:0];
      end
      if (host_req.addr == REG_SEQ_FIELD) begin
        seq_field_q <= host_req.wdata[12:0];
      end
      if (host_req.addr == REG_MSG_FIELDS) begin
        msg_fields_q <= host_req.wdata[21:0];
      end
      if (stage_offset < 16'h0010) begin
        stage_q[stage_offset[3:2]] <= host_req.wdata;
      end
    end
  end

  always_comb begin
    cfg.header_len = header_len_q;
    cfg.seq.offset = seq_field_q[7:0];
    cfg.seq.width = seq_field_q[11:8];
    cfg.seq.big_endian = seq_field_q[12];
    cfg.len_offset = msg_fields_q[3:0];
    cfg.len_wide = msg_fields_q[8];
    cfg.len_big_endian = msg_fields_q[9];
    cfg.type_offset = msg_fields_q[16+:WINDOW_IDX_W];
  end

  // Field ends of the staged template, kept beside each entry to keep them off the token path
  function automatic logic [8:0] staged_end(input logic [11:0] width_offset);
    return field_end(width_offset[7:0], width_offset[11:8]);
  endfunction

  always_comb begin
    logic two_sided;
    logic [8:0] lead_end;
    logic [8:0] size_end;
    two_sided = stage_q[0][30];
    lead_end = staged_end(stage_q[1][11:0]);
    stage_ends.price_end = staged_end(stage_q[2][11:0]);
    size_end = staged_end(stage_q[2][27:16]);
    if (two_sided) begin
      stage_ends.price_end = later(stage_ends.price_end, staged_end(stage_q[3][11:0]));
      size_end = later(size_end, staged_end(stage_q[3][27:16]));
    end else begin
      lead_end = later(lead_end, 9'(stage_q[1][23:16]));
    end
    stage_ends.decide_end = later(stage_ends.price_end, lead_end);
    // The size token carries the prices, so it waits for the price token's deciding byte
    stage_ends.size_end = later(size_end, stage_ends.decide_end);
    stage_ends.instrument = field_bytes(stage_q[1][12:0]);
    stage_ends.price1 = field_bytes(stage_q[2][12:0]);
    stage_ends.size1 = field_bytes(stage_q[2][28:16]);
    stage_ends.price2 = field_bytes(stage_q[3][12:0]);
    stage_ends.size2 = field_bytes(stage_q[3][28:16]);
  end

  // A template qualifies for the fixed latency when its price ends last, at message offset 15 or
  // later. The type offset is part of the rule, so MSG_FIELDS writes work it out again.
  function automatic logic qualifies(input logic [8:0] decide_end, input logic [8:0] price_end,
                                     input logic [WINDOW_IDX_W-1:0] type_offset);
    return (decide_end == price_end) && (price_end >= 9'(QUALIFY_PRICE_END))
        && (9'(type_offset) <= price_end);
  endfunction

  // Templates, committed whole from the staging words
  for (genvar t = 0; t < NUM_TEMPLATES; t++) begin : g_template
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        template_q[t] <= '0;
        ends_q[t] <= '0;
        qualify_q[t] <= 1'b0;
      end else if (host_write && (host_req.addr == REG_TPL_COMMIT)
                   && (host_req.wdata[TEMPLATE_IDX_W-1:0] == TEMPLATE_IDX_W'(t))) begin
        template_q[t].entry <= stage_q;
        template_q[t].parity <= parity_of(512'(stage_q));
        ends_q[t] <= stage_ends;
        qualify_q[t] <= qualifies(stage_ends.decide_end, stage_ends.price_end, cfg.type_offset);
      end else if (host_write && (host_req.addr == REG_MSG_FIELDS)) begin
        qualify_q[t] <=
            qualifies(ends_q[t].decide_end, ends_q[t].price_end, host_req.wdata[16+:WINDOW_IDX_W]);
      end
    end

    assign templates[t] = template_q[t].entry;
    assign template_derived[t] = ends_q[t];
    assign template_qualify[t] = qualify_q[t];
    assign template_ok[t] = template_q[t].parity == parity_of(512'(template_q[t].entry));
  end

  // Counters
  for (genvar n = 0; n < NUM_COUNTERS; n++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[n] <= '0;
      end else if (count_add[n] != 3'd0) begin
        count_q[n] <= count_q[n] + 32'(count_add[n]);
      end
    end
  end

  // Read mux
  always_comb begin
    read_data = '0;
    read_error = 1'b0;
    read_template = template_q[template_offset[TEMPLATE_IDX_W+3:4]];
    if (host_req.addr == REG_HEADER_LEN) begin
      read_data = {24'd0, header_len_q};
    end else if (host_req.addr == REG_SEQ_FIELD) begin
      read_data = {19'd0, seq_field_q};
    end else if (host_req.addr == REG_MSG_FIELDS) begin
      read_data = {10'd0, msg_fields_q};
    end else if ((stage_offset < 16'h0010) && (stage_offset[1:0] == 2'd0)) begin
      read_data = stage_q[stage_offset[3:2]];
    end else if (host_req.addr == REG_TPL_COMMIT) begin
      read_data = '0;
    end else if ((count_offset < 16'(4 * NUM_COUNTERS)) && (count_offset[1:0] == 2'd0)) begin
      for (int n = 0; n < NUM_COUNTERS; n++) begin
        if (count_offset[15:2] == 14'(n)) begin
          read_data = count_q[n];
        end
      end
    end else if ((template_offset < 16'(16 * NUM_TEMPLATES)) && (template_offset[1:0] == 2'd0)) begin
      read_data  = read_template.entry[32*template_offset[3:2]+:32];
      read_error = read_template.parity != parity_of(512'(read_template.entry));
    end else begin
      read_error = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_done_q  <= 1'b0;
      host_rdata_q <= '0;
      host_error_q <= 1'b0;
    end else begin
      host_done_q <= host_access;
      if (host_access) begin
        host_rdata_q <= host_req.write ? 32'd0 : read_data;
        host_error_q <= host_req.write ? (read_error && (host_req.addr != REG_TPL_COMMIT)) : read_error;
      end
    end
  end

  assign host_rsp.ready = host_done_q;
  assign host_rsp.rdata = host_rdata_q;
  assign host_rsp.error = host_error_q;

endmodule
