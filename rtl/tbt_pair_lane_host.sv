// Host window of one pair lane: the staging registers, the parameter banks and their swap, the
// pair commands and the status. Reads of a bank and commands wait for a cycle in which no message
// reads the parameter RAM, because the datapath goes first. One that has found no such cycle by
// s + HOST_WAIT_CYCLES - 1, s being the first cycle of its request, answers with an error and
// changes nothing, so traffic cannot hold the port. Every other access is answered at once.
module tbt_pair_lane_host
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
#(
    parameter  int unsigned LANE         = 0,
    parameter  int unsigned NUM_ROWS     = NUM_PAIRS / NUM_LANES,
    localparam int unsigned ROW_ADDR_W   = (NUM_ROWS > 1) ? $clog2(NUM_ROWS) : 1,
    localparam int unsigned PARAM_ADDR_W = (NUM_ROWS > 1) ? $clog2(2 * NUM_ROWS) : 1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  tbt_host_req_t                                 host_req,
    output tbt_host_rsp_t                                 host_rsp,
    input  logic                                          msg_take,
    input  tbt_lane_param_entry_t                         param_read_s1,
    input  logic                  [             7:0]      fsm_host_status,
    input  logic                                          fsm_host_status_flag,
    input  logic                  [             1:0]      lane_host_limit_valid,
    input  logic                                          lane_host_mirror_written,
    input  logic                  [             7:0]      lane_host_parity_errors,
    input  logic                  [             4:0]      lane_host_event_drops,
    input  logic                  [             2:0]      lane_host_remap_status,
    input  logic                  [    NUM_PERR-1:0]      lane_host_ram_write,
    output logic                                          host_lane_param_read,
    output logic                                          host_lane_param_write,
    output logic                  [PARAM_ADDR_W-1:0]      host_lane_param_addr,
    output tbt_lane_param_entry_t                         host_lane_param_entry,
    output logic                  [    NUM_ROWS-1:0]      host_lane_active_bank,
    output logic                  [    NUM_ROWS-1:0][1:0] host_lane_bank_valid,
    output tbt_pair_cmd_t                                 host_lane_cmd,
    output logic                  [  DEADLINE_W-1:0]      host_lane_cooldown,
    output logic                  [  DEADLINE_W-1:0]      host_lane_timeout,
    output logic                  [       ROW_W-1:0]      host_lane_row,
    output logic                                          host_lane_mirror_reset,
    output logic                  [    NUM_PERR-1:0]      host_lane_parity_inject
);

  // Register indices inside a 64-byte block
  localparam logic [3:0] REG_CONTROL = 4'd13;
  localparam logic [3:0] REG_COMMAND = 4'd14;
  localparam logic [3:0] REG_STATUS = 4'd15;
  localparam logic [3:0] REG_SWAP = 4'd13;
  localparam logic [3:0] REG_PARITY_INJECT = 4'd14;
  localparam logic [HOST_ADDR_W-7:0] COMMON_BLOCK = 10'h100;
  localparam logic [3:0] REG_LAST_PARAM = 4'd12;

  function automatic logic [31:0] param_field(input tbt_lane_param_t param,
                                              input logic [3:0] index);
    case (index)
      4'd0:    return param.beta;
      4'd1:    return param.mu[31:0];
      4'd2:    return {16'd0, param.mu[MU_W-1:32]};
      4'd3:    return param.recip;
      4'd4:    return {8'd0, param.entry};
      4'd5:    return {8'd0, param.exit_level};
      4'd6:    return {8'd0, param.hysteresis};
      4'd7:    return param.qty_a;
      4'd8:    return param.qty_b;
      4'd9:    return {16'd0, param.aggression};
      4'd10:   return param.cooldown;
      4'd11:   return param.timeout;
      4'd12:   return {22'd0, param.select_b, 2'd0, param.select_a, 2'd0, param.mode};
      default: return '0;
    endcase
  endfunction

  logic [NUM_ROWS-1:0]      active_bank;
  logic [NUM_ROWS-1:0][1:0] bank_valid;
  logic [NUM_ROWS-1:0]      swap_request;
  logic                     host_param_read;

  typedef enum logic [1:0] {
    HOST_IDLE = 2'd0,
    HOST_WAIT_PORT = 2'd1,
    HOST_READ_DATA = 2'd2
  } host_state_e;

  localparam int unsigned WAIT_W = $clog2(HOST_WAIT_CYCLES);

  host_state_e                  host_state;
  logic            [WAIT_W-1:0] host_wait;
  logic                         host_give_up;
  logic                         host_in_pair;
  logic                         host_in_lane;
  logic            [       3:0] host_index;
  logic            [ ROW_W-1:0] host_row;
  logic            [PAIR_W+1:0] host_block;
  logic                         host_new;
  tbt_lane_param_t              stage;
  logic                         host_is_command;
  logic                         host_control;
  logic                         host_swap;
  tbt_host_cmd_e                host_held_cmd;
  tbt_pair_state_e              host_held_state;

  assign host_lane_active_bank = active_bank;
  assign host_lane_bank_valid  = bank_valid;
  assign host_lane_param_read  = host_param_read;
  assign host_lane_row         = host_row;

  // A bank never committed reads as zeros
  logic                  host_bank_valid;
  logic                  host_param_error;
  tbt_lane_param_t       host_param;

  logic                  row_active_bank;
  logic            [1:0] row_bank_valid;
  logic                  row_swap_request;

  always_comb begin
    row_active_bank  = 1'b0;
    row_bank_valid   = '0;
    row_swap_request = 1'b0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (ROW_ADDR_W'(host_row) == ROW_ADDR_W'(r)) begin
        row_active_bank  = active_bank[r];
        row_bank_valid   = bank_valid[r];
        row_swap_request = swap_request[r];
      end
    end
  end

  // The bank's validity is taken with the read, so the answer path starts at a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_bank_valid <= 1'b0;
    end else if (host_param_read) begin
      host_bank_valid <= row_bank_valid[row_active_bank];
    end
  end

  assign host_param_error = host_bank_valid && parity_of(512'(param_read_s1));
  assign host_param = host_bank_valid ? param_read_s1.param : '0;

  assign host_block = host_req.addr[HOST_ADDR_W-1:6];
  assign host_index = host_req.addr[5:2];
  assign host_row = ROW_W'(host_block >> LANE_W);
  assign host_in_pair = (host_block[PAIR_W+1:PAIR_W] == 2'b00)
      && (host_block[LANE_W-1:0] == LANE_W'(LANE)) && (32'(host_row) < NUM_ROWS);
  assign host_in_lane = host_block == COMMON_BLOCK;
  assign host_new = host_req.valid && !host_rsp.ready && (host_state == HOST_IDLE);
  assign host_param_read = (host_state == HOST_WAIT_PORT) && !msg_take;

  // host_wait is k in cycle s + k. A message in s + HOST_WAIT_CYCLES - 1, the last cycle that could
  // serve the access, makes it give up.
  assign host_give_up = (host_state == HOST_WAIT_PORT) && msg_take
      && (host_wait == WAIT_W'(HOST_WAIT_CYCLES - 1));
  assign host_lane_param_addr = PARAM_ADDR_W'({
    ROW_ADDR_W'(host_row), (host_state == HOST_IDLE) ? !row_active_bank : row_active_bank
  });
  assign host_lane_param_entry = '{
          param: stage,
          parity: parity_of(512'(stage)) ^ host_lane_parity_inject[PERR_PARAM]
      };
  assign host_lane_param_write = host_new && host_req.write && host_in_pair && (host_index == REG_CONTROL)
      && host_req.wdata[0];
  assign host_is_command = host_in_pair && (host_index == REG_COMMAND);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_state      <= HOST_IDLE;
      host_wait       <= '0;
      host_rsp        <= '0;
      host_held_cmd   <= HCMD_NONE;
      host_held_state <= PAIR_FLAT;
    end else begin
      host_rsp <= '0;
      case (host_state)
        HOST_IDLE: begin
          if (host_new) begin
            host_held_cmd   <= tbt_host_cmd_e'(host_req.wdata[2:0]);
            host_held_state <= tbt_pair_state_e'(host_req.wdata[6:4]);
            if (host_in_pair && ((!host_req.write && (host_index <= REG_LAST_PARAM))
                                 || (host_req.write && host_is_command))) begin
              host_state <= HOST_WAIT_PORT;
              host_wait  <= WAIT_W'(1);
            end else begin
              host_rsp.ready <= 1'b1;
              if (host_in_lane) begin
                if (!host_req.write && (host_index <= REG_LAST_PARAM)) begin
                  host_rsp.rdata <= param_field(stage, host_index);
                end else if (!host_req.write && (host_index == REG_PARITY_INJECT)) begin
                  host_rsp.rdata <= 32'(host_lane_parity_inject);
                end
                host_rsp.error <= host_index > REG_PARITY_INJECT;
              end else if (host_in_pair) begin
                if (host_req.write) begin
                  host_rsp.error <= host_index != REG_CONTROL;
                end else if (host_index == REG_STATUS) begin
                  host_rsp.rdata <= {
                    lane_host_remap_status,
                    lane_host_event_drops,
                    lane_host_parity_errors,
                    lane_host_limit_valid,
                    lane_host_mirror_written,
                    fsm_host_status_flag,
                    row_swap_request,
                    row_bank_valid,
                    row_active_bank,
                    fsm_host_status
                  };
                end
              end else begin
                host_rsp.error <= 1'b1;
              end
            end
          end
        end
        HOST_WAIT_PORT: begin
          host_wait <= host_wait + 1'b1;
          if (host_param_read) begin
            host_state <= HOST_READ_DATA;
          end else if (host_give_up) begin
            host_state     <= HOST_IDLE;
            host_rsp.ready <= 1'b1;
            host_rsp.error <= 1'b1;
          end
        end
        default: begin
          host_state     <= HOST_IDLE;
          host_rsp.ready <= 1'b1;
          host_rsp.error <= host_param_error;
          if (!host_is_command) begin
            host_rsp.rdata <= param_field(host_param, host_index);
          end
        end
      endcase
    end
  end

  // A command enters the lane in the cycle its row's parameters come back
  always_comb begin
    host_lane_cmd = '0;
    host_lane_cmd.valid = (host_state == HOST_READ_DATA) && host_is_command && !host_param_error;
    host_lane_cmd.cmd = host_held_cmd;
    host_lane_cmd.row = host_row;
    host_lane_cmd.force_state = host_held_state;
  end

  assign host_lane_cooldown = host_param.cooldown;
  assign host_lane_timeout  = host_param.timeout;

  // Staging registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else if (host_new && host_req.write && host_in_lane) begin
      case (host_index)
        4'd0:  stage.beta <= host_req.wdata;
        4'd1:  stage.mu[31:0] <= host_req.wdata;
        4'd2:  stage.mu[MU_W-1:32] <= host_req.wdata[MU_W-33:0];
        4'd3:  stage.recip <= host_req.wdata;
        4'd4:  stage.entry <= host_req.wdata[THRESH_W-1:0];
        4'd5:  stage.exit_level <= host_req.wdata[THRESH_W-1:0];
        4'd6:  stage.hysteresis <= host_req.wdata[THRESH_W-1:0];
        4'd7:  stage.qty_a <= host_req.wdata;
        4'd8:  stage.qty_b <= host_req.wdata;
        4'd9:  stage.aggression <= host_req.wdata[AGGRESSION_W-1:0];
        4'd10: stage.cooldown <= host_req.wdata;
        4'd11: stage.timeout <= host_req.wdata;
        4'd12: begin
          stage.mode     <= tbt_pair_mode_e'(host_req.wdata[1:0]);
          stage.select_a <= tbt_price_sel_e'(host_req.wdata[5:4]);
          stage.select_b <= tbt_price_sel_e'(host_req.wdata[9:8]);
        end
        default: begin
        end
      endcase
    end
  end

  // Error injection: each bit arms one RAM and clears with that RAM's next write
  logic inject_write;

  assign inject_write = host_new && host_req.write && host_in_lane
      && (host_index == REG_PARITY_INJECT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_lane_parity_inject <= '0;
    end else if (inject_write) begin
      host_lane_parity_inject <= host_req.wdata[NUM_PERR-1:0];
    end else begin
      host_lane_parity_inject <= host_lane_parity_inject & ~lane_host_ram_write;
    end
  end

  // Banks and swap requests
  assign host_control = host_new && host_req.write && host_in_pair && (host_index == REG_CONTROL);
  assign host_swap = host_new && host_req.write && host_in_lane && (host_index == REG_SWAP)
      && host_req.wdata[0];
  assign host_lane_mirror_reset = host_control && host_req.wdata[2];

  for (genvar r = 0; r < NUM_ROWS; r++) begin : g_row
    logic host_hit;
    assign host_hit = host_control && (ROW_ADDR_W'(host_row) == ROW_ADDR_W'(r));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_bank[r]  <= 1'b0;
        bank_valid[r]   <= '0;
        swap_request[r] <= 1'b0;
      end else begin
        if (host_hit && host_req.wdata[0]) begin
          bank_valid[r][!active_bank[r]] <= 1'b1;
        end
        if (host_swap && swap_request[r]) begin
          active_bank[r]  <= !active_bank[r];
          swap_request[r] <= 1'b0;
        end else if (host_hit && host_req.wdata[1]) begin
          swap_request[r] <= 1'b1;
        end
      end
    end
  end

endmodule
