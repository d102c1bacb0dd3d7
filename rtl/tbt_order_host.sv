// Register window of the order builder, with the body RAM, the session header
// banks and the per-session counters. A body or header commit sums its staged
// bytes one word a cycle before it writes, so the host waits a few cycles. The
// order path always wins the body RAM, and a host write to a session counter
// waits for a cycle in which the order path leaves that counter alone.
module tbt_order_host
  import tbt_pkg::*;
  import tbt_order_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS_P = tbt_pkg::NUM_INSTRUMENTS,
    parameter int unsigned NUM_SESSIONS_P    = tbt_pkg::NUM_SESSIONS
) (
    input  logic          clk,
    input  logic          rst_n,
    input  tbt_host_req_t host_req,
    output tbt_host_rsp_t host_rsp,

    // Body RAM read by the order path
    input  logic               build_host_body_re,
    input  logic [ INST_W-1:0] build_host_body_addr,
    output logic [BODY_W+16:0] host_build_body,

    // Session state
    output tbt_session_bank_t [NUM_SESSIONS_P-1:0]       host_build_bank,
    output logic              [NUM_SESSIONS_P-1:0][31:0] host_build_snd_nxt,
    output logic              [NUM_SESSIONS_P-1:0][15:0] host_build_ip_id,
    output logic              [              31:0]       host_build_order_id,
    input  logic              [NUM_SESSIONS_P-1:0]       build_host_session_busy,
    input  logic                                         build_host_order_start,
    input  logic              [     SESSION_W-1:0]       build_host_start_session,
    input  logic                                         build_host_snd_commit,
    input  logic              [     SESSION_W-1:0]       build_host_snd_session,
    input  logic              [              31:0]       build_host_snd_value,

    // Counters and status
    input logic                               build_host_order_sent,
    input logic                               build_host_order_aborted,
    input logic                               build_host_frame_sent,
    input logic                               build_host_parity,
    input logic                               store_host_drop,
    input logic                               events_host_unverified,
    input logic [$clog2(ORDER_QUEUE_DEPTH):0] queue_host_used,
    input logic [      $clog2(STORE_DESCS):0] store_host_frames,
    input logic [             STORE_ADDR_W:0] store_host_words,

    // Parity injection into the host frame store
    output logic host_store_inject,
    input  logic store_host_row_written
);

  localparam int unsigned INST_ADDR_W = (NUM_INSTRUMENTS_P > 1) ? $clog2(NUM_INSTRUMENTS_P) : 1;
  localparam int unsigned BODY_RAM_W = BODY_W + 17;
  localparam int unsigned HEADER_STAGE_W = 32 * HEADER_STAGE_WORDS;

  // Register offsets
  localparam logic [15:0] REG_STATUS = 16'h0000;
  localparam logic [15:0] REG_ORDER_ID = 16'h0004;
  localparam logic [15:0] REG_ORDERS_SENT = 16'h0008;
  localparam logic [15:0] REG_ORDERS_ABORTED = 16'h000C;
  localparam logic [15:0] REG_HOST_FRAMES_SENT = 16'h0010;
  localparam logic [15:0] REG_HOST_FRAMES_DROPPED = 16'h0014;
  localparam logic [15:0] REG_PARITY_ERRORS = 16'h0018;
  localparam logic [15:0] REG_UNVERIFIED_SENDS = 16'h001C;
  localparam logic [15:0] REG_PARITY_INJECT = 16'h0020;
  localparam logic [15:0] REG_BODY_STAGE = 16'h0100;
  localparam logic [15:0] REG_BODY_COMMIT = 16'h0140;
  localparam logic [15:0] REG_BODY_LOAD = 16'h0144;
  localparam logic [15:0] REG_BODY_SUM = 16'h0148;
  localparam logic [15:0] REG_HEADER_STAGE = 16'h0200;
  localparam logic [15:0] REG_PATCH_SIDE = 16'h0238;
  localparam logic [15:0] REG_PATCH_FIELDS = 16'h023C;
  localparam logic [15:0] REG_HEADER_COMMIT = 16'h0240;
  localparam logic [15:0] REG_SESSION = 16'h0400;
  localparam logic [4:0] SESSION_SND_NXT = 5'h00;
  localparam logic [4:0] SESSION_IP_ID = 5'h04;
  localparam logic [4:0] SESSION_STATUS = 5'h08;
  localparam logic [4:0] SESSION_SUMS = 5'h0C;

  typedef enum logic [2:0] {
    HOST_IDLE,
    HOST_BODY_SUM,
    HOST_BODY_FOLD,
    HOST_BODY_WRITE,
    HOST_BODY_READ,
    HOST_BODY_DATA,
    HOST_HEADER_SUM,
    HOST_RESPOND
  } host_state_e;

  host_state_e state_q;
  logic [4:0] step_q;
  logic [INST_ADDR_W-1:0] target_q;
  logic [SESSION_W-1:0] target_session_q;
  // Unfolded sums: the 32 body halfwords reach 0x1FFFE0, the header terms much less
  logic [20:0] sum_q;
  logic [20:0] ip_acc_q;
  logic [20:0] tcp_acc_q;
  tbt_host_rsp_t rsp_q;

  logic [BODY_W-1:0] body_stage_q;
  logic [15:0] body_sum_q;
  logic body_parity_q;
  logic [HEADER_STAGE_W-1:0] header_stage_q;
  logic [31:0] patch_side_q;
  logic [31:0] patch_fields_q;

  tbt_session_bank_t [NUM_SESSIONS_P-1:0][1:0] bank_q;
  logic [NUM_SESSIONS_P-1:0] active_q;
  logic [NUM_SESSIONS_P-1:0] pending_q;
  logic [2**SESSION_W-1:0] active_all;
  logic [2**SESSION_W-1:0] pending_all;
  logic [NUM_SESSIONS_P-1:0][31:0] snd_nxt_q;
  logic [NUM_SESSIONS_P-1:0][15:0] ip_id_q;
  logic [31:0] order_id_q;

  logic [31:0] orders_sent_q;
  logic [31:0] orders_aborted_q;
  logic [31:0] host_frames_sent_q;
  logic [31:0] host_frames_dropped_q;
  logic [31:0] parity_errors_q;
  logic [31:0] unverified_sends_q;
  logic inject_body_q;
  logic inject_header_q;
  logic inject_store_q;
  logic write_inject;

  logic take;
  logic [15:0] addr;
  logic is_session;
  logic [SESSION_W-1:0] session_index;
  logic session_in_range;
  logic [4:0] session_reg;
  logic [31:0] read_data;
  logic read_error;
  logic target_in_range;

  logic ram_en;
  logic ram_we;
  logic [INST_ADDR_W-1:0] ram_addr;
  logic [BODY_RAM_W-1:0] ram_wdata;
  logic [BODY_RAM_W-1:0] ram_rdata;
  logic host_ram_free;

  logic write_snd_nxt;
  logic write_ip_id;
  logic write_order_id;
  logic counter_conflict;

  logic [15:0] stage_half_a;
  logic [15:0] stage_half_b;
  logic [15:0] header_half;
  logic [15:0] sum_folded;
  logic [15:0] ip_folded;
  logic [15:0] tcp_folded;
  tbt_session_bank_t new_bank;
  logic bank_write;

  assign bank_write = (state_q == HOST_HEADER_SUM) && (step_q == 5'd20);

  // Request decode
  assign take = host_req.valid && !rsp_q.ready && (state_q == HOST_IDLE);
  assign addr = host_req.addr;
  assign is_session = addr[15:10] == REG_SESSION[15:10];
  assign session_index = addr[5+:SESSION_W];
  assign session_in_range = is_session && (32'(addr[9:5]) < NUM_SESSIONS_P);
  assign session_reg = addr[4:0];
  assign target_in_range = 32'(host_req.wdata[INST_W-1:0]) < NUM_INSTRUMENTS_P;

  assign write_snd_nxt = take && host_req.write && session_in_range
      && (session_reg == SESSION_SND_NXT);
  assign write_ip_id = take && host_req.write && session_in_range && (session_reg == SESSION_IP_ID);
  assign write_order_id = take && host_req.write && (addr == REG_ORDER_ID);
  assign write_inject = take && host_req.write && (addr == REG_PARITY_INJECT);
  assign counter_conflict = (write_snd_nxt && build_host_snd_commit
      && (build_host_snd_session == session_index))
      || (write_ip_id && build_host_order_start && (build_host_start_session == session_index))
      || (write_order_id && build_host_order_start);

  // Read mux
  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    if (session_in_range) begin
      case (session_reg)
        SESSION_SND_NXT: read_data = snd_nxt_q[session_index];
        SESSION_IP_ID: read_data = {16'd0, ip_id_q[session_index]};
        SESSION_STATUS: begin
          read_data[0] = active_all[session_index];
          read_data[1] = pending_all[session_index];
          read_data[2] = bank_q[session_index][active_all[session_index]].valid;
        end
        SESSION_SUMS: begin
          read_data = {
            bank_q[session_index][active_all[session_index]].ip_sum,
            bank_q[session_index][active_all[session_index]].tcp_sum
          };
        end
        default: read_error = 1'b1;
      endcase
    end else if ((addr >= REG_BODY_STAGE) && (addr < REG_BODY_COMMIT)) begin
      read_data = body_stage_q[32*addr[5:2]+:32];
    end else if ((addr >= REG_HEADER_STAGE) && (addr < REG_PATCH_SIDE)) begin
      for (int w = 0; w < HEADER_STAGE_WORDS; w++) begin
        if (32'(addr[5:2]) == w) begin
          read_data = header_stage_q[32*w+:32];
        end
      end
    end else begin
      case (addr)
        REG_STATUS: begin
          read_data[4:0]   = 5'(queue_host_used);
          read_data[12:8]  = 5'(store_host_frames);
          read_data[25:16] = 10'(store_host_words);
        end
        REG_ORDER_ID: read_data = order_id_q;
        REG_ORDERS_SENT: read_data = orders_sent_q;
        REG_ORDERS_ABORTED: read_data = orders_aborted_q;
        REG_HOST_FRAMES_SENT: read_data = host_frames_sent_q;
        REG_HOST_FRAMES_DROPPED: read_data = host_frames_dropped_q;
        REG_PARITY_ERRORS: read_data = parity_errors_q;
        REG_UNVERIFIED_SENDS: read_data = unverified_sends_q;
        REG_PARITY_INJECT: read_data = {29'd0, inject_store_q, inject_header_q, inject_body_q};
        REG_BODY_SUM: read_data = {16'd0, body_sum_q};
        REG_PATCH_SIDE: read_data = patch_side_q;
        REG_PATCH_FIELDS: read_data = patch_fields_q;
        default: read_error = 1'b1;
      endcase
    end
  end

  // Staged halfwords, big-endian as on the wire
  assign stage_half_a = {body_stage_q[32*step_q[3:0]+:8], body_stage_q[32*step_q[3:0]+8+:8]};
  assign stage_half_b = {body_stage_q[32*step_q[3:0]+16+:8], body_stage_q[32*step_q[3:0]+24+:8]};
  always_comb begin
    header_half = '0;
    for (int k = 0; k < HEADER_BYTES / 2; k++) begin
      if (32'(step_q) + 7 == k) begin
        header_half = {header_stage_q[16*k+:8], header_stage_q[16*k+8+:8]};
      end
    end
  end

  function automatic logic [15:0] fold20(input logic [20:0] value);
    logic [16:0] once;
    once = {1'b0, value[15:0]} + {12'd0, value[20:16]};
    return once[15:0] + {15'd0, once[16]};
  endfunction

  assign sum_folded = fold20(sum_q);
  assign ip_folded  = fold20(ip_acc_q);
  assign tcp_folded = fold20(tcp_acc_q);

  always_comb begin
    new_bank = '0;
    new_bank.valid = 1'b1;
    new_bank.patch.side_offset = patch_side_q[PATCH_OFFSET_W-1:0];
    new_bank.patch.buy_code = patch_side_q[15:8];
    new_bank.patch.sell_code = patch_side_q[23:16];
    new_bank.patch.price_offset = patch_fields_q[PATCH_OFFSET_W-1:0];
    new_bank.patch.size_offset = patch_fields_q[8+:PATCH_OFFSET_W];
    new_bank.patch.id_offset = patch_fields_q[16+:PATCH_OFFSET_W];
    new_bank.patch.little_endian = patch_fields_q[24];
    new_bank.ip_sum = ip_folded;
    new_bank.tcp_sum = tcp_folded;
    new_bank.header = header_stage_q[HEADER_W-1:0];
    new_bank.parity = ^{inject_header_q, new_bank.valid, new_bank.patch, new_bank.ip_sum,
                        new_bank.tcp_sum, new_bank.header};
  end

  // Body RAM, order path first
  assign host_ram_free = !build_host_body_re;
  assign ram_en = build_host_body_re
      || (host_ram_free && ((state_q == HOST_BODY_WRITE) || (state_q == HOST_BODY_READ)));
  assign ram_we = !build_host_body_re && (state_q == HOST_BODY_WRITE);
  assign ram_addr = build_host_body_re ? INST_ADDR_W'(build_host_body_addr) : target_q;
  assign ram_wdata = {body_parity_q ^ inject_body_q, body_sum_q, body_stage_q};

  tbt_ram_1rw #(
      .DEPTH(NUM_INSTRUMENTS_P),
      .WIDTH(BODY_RAM_W)
  ) u_body_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign host_build_body = ram_rdata;

  // Host state machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HOST_IDLE;
      step_q <= '0;
      target_q <= '0;
      target_session_q <= '0;
      sum_q <= '0;
      ip_acc_q <= '0;
      tcp_acc_q <= '0;
      rsp_q <= '0;
      body_stage_q <= '0;
      body_sum_q <= '0;
      body_parity_q <= 1'b0;
      header_stage_q <= '0;
      patch_side_q <= '0;
      patch_fields_q <= '0;
    end else begin
      rsp_q.ready <= 1'b0;
      case (state_q)
        HOST_IDLE: begin
          if (take) begin
            rsp_q.rdata <= '0;
            rsp_q.error <= 1'b0;
            if (!host_req.write) begin
              rsp_q.ready <= 1'b1;
              rsp_q.rdata <= read_data;
              rsp_q.error <= read_error;
            end else if ((addr >= REG_BODY_STAGE) && (addr < REG_BODY_COMMIT)) begin
              body_stage_q[32*addr[5:2]+:32] <= host_req.wdata;
              rsp_q.ready <= 1'b1;
            end else if ((addr >= REG_HEADER_STAGE) && (addr < REG_PATCH_SIDE)) begin
              for (int w = 0; w < HEADER_STAGE_WORDS; w++) begin
                if (32'(addr[5:2]) == w) begin
                  header_stage_q[32*w+:32] <= host_req.wdata;
                end
              end
              rsp_q.ready <= 1'b1;
            end else if (addr == REG_PATCH_SIDE) begin
              patch_side_q <= host_req.wdata;
              rsp_q.ready  <= 1'b1;
            end else if (addr == REG_PATCH_FIELDS) begin
              patch_fields_q <= host_req.wdata;
              rsp_q.ready <= 1'b1;
            end else if ((addr == REG_BODY_COMMIT) || (addr == REG_BODY_LOAD)) begin
              target_q <= INST_ADDR_W'(host_req.wdata[INST_W-1:0]);
              step_q <= '0;
              sum_q <= '0;
              if (!target_in_range) begin
                rsp_q.ready <= 1'b1;
                rsp_q.error <= 1'b1;
              end else if (addr == REG_BODY_COMMIT) begin
                state_q <= HOST_BODY_SUM;
              end else begin
                state_q <= HOST_BODY_READ;
              end
            end else if (addr == REG_HEADER_COMMIT) begin
              target_session_q <= host_req.wdata[SESSION_W-1:0];
              step_q <= '0;
              ip_acc_q <= '0;
              tcp_acc_q <= 21'(ORDER_TCP_LEN) + 21'd6;
              if (32'(host_req.wdata[SESSION_W-1:0]) >= NUM_SESSIONS_P) begin
                rsp_q.ready <= 1'b1;
                rsp_q.error <= 1'b1;
              end else begin
                state_q <= HOST_HEADER_SUM;
              end
            end else if (write_inject) begin
              rsp_q.ready <= 1'b1;
            end else if (write_snd_nxt || write_ip_id || write_order_id) begin
              // A clash with the order path is retried on the next cycle
              rsp_q.ready <= !counter_conflict;
            end else begin
              rsp_q.ready <= 1'b1;
              rsp_q.error <= 1'b1;
            end
          end
        end

        HOST_BODY_SUM: begin
          sum_q  <= sum_q + 21'(stage_half_a) + 21'(stage_half_b);
          step_q <= step_q + 1'b1;
          if (step_q == 5'(BODY_STAGE_WORDS - 1)) begin
            state_q <= HOST_BODY_FOLD;
          end
        end

        HOST_BODY_FOLD: begin
          body_sum_q <= sum_folded;
          body_parity_q <= ^{sum_folded, body_stage_q};
          state_q <= HOST_BODY_WRITE;
        end

        HOST_BODY_WRITE: begin
          if (host_ram_free) begin
            state_q <= HOST_RESPOND;
          end
        end

        HOST_BODY_READ: begin
          if (host_ram_free) begin
            state_q <= HOST_BODY_DATA;
          end
        end

        HOST_BODY_DATA: begin
          body_stage_q <= ram_rdata[BODY_W-1:0];
          body_sum_q <= ram_rdata[BODY_W+:16];
          rsp_q.error <= ^ram_rdata;
          state_q <= HOST_RESPOND;
        end

        HOST_HEADER_SUM: begin
          step_q <= step_q + 1'b1;
          // Halfwords 7 to 26 are bytes 14 to 53, and step 20 writes the bank
          case (step_q + 5'd7)
            5'd8, 5'd9, 5'd12: ;
            5'd7, 5'd10, 5'd11: ip_acc_q <= ip_acc_q + 21'(header_half);
            5'd13, 5'd14, 5'd15, 5'd16: begin
              ip_acc_q  <= ip_acc_q + 21'(header_half);
              tcp_acc_q <= tcp_acc_q + 21'(header_half);
            end
            5'd19, 5'd20, 5'd25, 5'd27: ;
            default: tcp_acc_q <= tcp_acc_q + 21'(header_half);
          endcase
          if (step_q == 5'd20) begin
            state_q <= HOST_RESPOND;
          end
        end

        HOST_RESPOND: begin
          rsp_q.ready <= 1'b1;
          state_q <= HOST_IDLE;
        end

        default: state_q <= HOST_IDLE;
      endcase
    end
  end

  // Padded to every session number, so a session field indexes them at any session count
  assign active_all  = (2 ** SESSION_W)'(active_q);
  assign pending_all = (2 ** SESSION_W)'(pending_q);

  // Session banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= '0;
      active_q <= '0;
      pending_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS_P; s++) begin
        if (bank_write && (target_session_q == SESSION_W'(s))) begin
          pending_q[s] <= 1'b1;
        end else if (pending_q[s] && !build_host_session_busy[s]) begin
          active_q[s]  <= !active_q[s];
          pending_q[s] <= 1'b0;
        end
      end
      if (bank_write) begin
        bank_q[target_session_q][!active_all[target_session_q]] <= new_bank;
      end
    end
  end

  // Session counters, order path first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snd_nxt_q  <= '0;
      ip_id_q    <= '0;
      order_id_q <= '0;
    end else begin
      if (build_host_snd_commit) begin
        snd_nxt_q[build_host_snd_session] <= build_host_snd_value;
      end
      if (build_host_order_start) begin
        ip_id_q[build_host_start_session] <= ip_id_q[build_host_start_session] + 1'b1;
        order_id_q <= order_id_q + 1'b1;
      end
      if (!counter_conflict) begin
        if (write_snd_nxt) begin
          snd_nxt_q[session_index] <= host_req.wdata;
        end
        if (write_ip_id) begin
          ip_id_q[session_index] <= host_req.wdata[15:0];
        end
        if (write_order_id) begin
          order_id_q <= host_req.wdata;
        end
      end
    end
  end

  // Parity error injection, one write of each table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_body_q   <= 1'b0;
      inject_header_q <= 1'b0;
      inject_store_q  <= 1'b0;
    end else if (write_inject) begin
      inject_body_q   <= host_req.wdata[0];
      inject_header_q <= host_req.wdata[1];
      inject_store_q  <= host_req.wdata[2];
    end else begin
      if (ram_we) begin
        inject_body_q <= 1'b0;
      end
      if (bank_write) begin
        inject_header_q <= 1'b0;
      end
      if (store_host_row_written) begin
        inject_store_q <= 1'b0;
      end
    end
  end

  assign host_store_inject = inject_store_q;

  // Event counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orders_sent_q <= '0;
      orders_aborted_q <= '0;
      host_frames_sent_q <= '0;
      host_frames_dropped_q <= '0;
      parity_errors_q <= '0;
      unverified_sends_q <= '0;
    end else begin
      if (build_host_order_sent) orders_sent_q <= orders_sent_q + 1'b1;
      if (build_host_order_aborted) orders_aborted_q <= orders_aborted_q + 1'b1;
      if (build_host_frame_sent) host_frames_sent_q <= host_frames_sent_q + 1'b1;
      if (store_host_drop) host_frames_dropped_q <= host_frames_dropped_q + 1'b1;
      if (build_host_parity) parity_errors_q <= parity_errors_q + 1'b1;
      if (events_host_unverified) unverified_sends_q <= unverified_sends_q + 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SESSIONS_P; s++) begin
      host_build_bank[s] = bank_q[s][active_q[s]];
    end
  end

  assign host_build_snd_nxt = snd_nxt_q;
  assign host_build_ip_id = ip_id_q;
  assign host_build_order_id = order_id_q;
  assign host_rsp = rsp_q;

endmodule
