// Command dispatcher
//
// Takes one command at a time from the queue, runs the checks that belong to
// the host (opcode, channel range, descriptor), and hands the command to the
// channel manager or the search, or answers it here with a local
// acknowledgment. The search checks ACQ fields itself and answers BUSY when
// its queue is full, so the dispatcher only waits for its short check pipeline.
module ppy_host_dispatch
  import ppy_pkg::*;
#(
    parameter int NUM_CHANNELS = 48
) (
    input logic core_clk,
    input logic core_rst_n,

    input descriptor_t [NUM_DESCRIPTORS-1:0] regs_dispatch_descriptors,

    // Queue
    output logic                           dispatch_queue_pop,
    input  logic                           queue_dispatch_empty,
    input  logic [         7:0]            queue_dispatch_opcode,
    input  logic [NUM_ARGS-1:0][ARG_W-1:0] queue_dispatch_args,
    input  logic [CMD_ID_W-1:0]            queue_dispatch_cmd_id,

    // Channel manager
    output logic host_mgr_cmd_valid,
    input  logic mgr_host_cmd_ready,
    output cmd_t host_mgr_cmd,

    // Search
    output logic host_search_cmd_valid,
    input  logic search_host_cmd_ready,
    output cmd_t host_search_cmd,

    // Local acknowledgments
    output logic dispatch_ack_valid,
    input  logic ack_dispatch_ready,
    output ack_t dispatch_ack
);

  typedef enum logic [2:0] {
    DISPATCH_IDLE,
    DISPATCH_FETCH,
    DISPATCH_SEND_MGR,
    DISPATCH_SEND_SEARCH,
    DISPATCH_SEND_ACK
  } dispatch_state_e;

  typedef enum logic [1:0] {
    ROUTE_LOCAL,
    ROUTE_MGR,
    ROUTE_SEARCH
  } route_e;

  dispatch_state_e              state_q;
  cmd_t                         cmd_q;
  ack_t                         ack_q;
  logic                         handed_over;
  logic                         start_fetch;

  // Checks on the fetched entry
  channel_t                     channel;
  logic            [DESC_W-1:0] descriptor_index;
  descriptor_t                  descriptor;
  logic                         channel_in_range;
  route_e                       route;
  ack_status_e                  local_status;

  // ACQ names its descriptor in ARG0[18:16], every other command in ARG0[10:8]
  assign channel = queue_dispatch_args[0][CHAN_W-1:0];
  assign descriptor_index = (queue_dispatch_opcode == OP_ACQ) ? queue_dispatch_args[0][18:16] :
      queue_dispatch_args[0][10:8];
  assign descriptor = regs_dispatch_descriptors[descriptor_index];
  assign channel_in_range = (CHAN_W + 1)'(channel) < (CHAN_W + 1)'(NUM_CHANNELS);

  always_comb begin
    route = ROUTE_LOCAL;
    local_status = ACK_BAD_OPCODE;
    case (queue_dispatch_opcode)
      OP_TRK: begin
        if (!channel_in_range) local_status = ACK_BAD_CHANNEL;
        else if (descriptor.samples_per_chip == '0) local_status = ACK_BAD_DESCRIPTOR;
        else route = ROUTE_MGR;
      end
      OP_RECFG, OP_STOP, OP_SYNC: begin
        if (!channel_in_range) local_status = ACK_BAD_CHANNEL;
        else route = ROUTE_MGR;
      end
      OP_LATCH: route = ROUTE_MGR;
      OP_ACQ, OP_ABORT: route = ROUTE_SEARCH;
      default: local_status = ACK_BAD_OPCODE;
    endcase
  end

  // Sequencing
  assign handed_over = (state_q == DISPATCH_SEND_MGR && mgr_host_cmd_ready)
      || (state_q == DISPATCH_SEND_SEARCH && search_host_cmd_ready)
      || (state_q == DISPATCH_SEND_ACK && ack_dispatch_ready);
  assign start_fetch = !queue_dispatch_empty && (state_q == DISPATCH_IDLE || handed_over);
  assign dispatch_queue_pop = start_fetch;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q <= DISPATCH_IDLE;
    end else begin
      case (state_q)
        DISPATCH_FETCH: begin
          case (route)
            ROUTE_MGR: state_q <= DISPATCH_SEND_MGR;
            ROUTE_SEARCH: state_q <= DISPATCH_SEND_SEARCH;
            default: state_q <= DISPATCH_SEND_ACK;
          endcase
        end
        DISPATCH_IDLE, DISPATCH_SEND_MGR, DISPATCH_SEND_SEARCH, DISPATCH_SEND_ACK: begin
          if (start_fetch) state_q <= DISPATCH_FETCH;
          else if (handed_over) state_q <= DISPATCH_IDLE;
        end
        default: state_q <= DISPATCH_IDLE;
      endcase
    end
  end

  // Command and local acknowledgment, formed in the fetch clock
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cmd_q <= '0;
      ack_q <= '0;
    end else if (state_q == DISPATCH_FETCH) begin
      cmd_q.desc <= descriptor;
      cmd_q.args <= queue_dispatch_args;
      cmd_q.opcode <= opcode_e'(queue_dispatch_opcode);
      cmd_q.cmd_id <= queue_dispatch_cmd_id;
      ack_q.start_block <= '0;
      ack_q.detail <= '0;
      ack_q.generation <= '0;
      case (queue_dispatch_opcode)
        OP_TRK, OP_RECFG, OP_STOP, OP_SYNC: ack_q.channel <= channel;
        default: ack_q.channel <= '0;
      endcase
      ack_q.status <= local_status;
      ack_q.opcode <= opcode_e'(queue_dispatch_opcode);
      ack_q.cmd_id <= queue_dispatch_cmd_id;
    end
  end

  assign host_mgr_cmd_valid = state_q == DISPATCH_SEND_MGR;
  assign host_mgr_cmd = cmd_q;
  assign host_search_cmd_valid = state_q == DISPATCH_SEND_SEARCH;
  assign host_search_cmd = cmd_q;
  assign dispatch_ack_valid = state_q == DISPATCH_SEND_ACK;
  assign dispatch_ack = ack_q;

endmodule
