// ACQ and ABORT intake for the search
//
// We check one command at a time. An ACQ needs 13 products for its size and
// rate checks, which share one 32 x 8 multiplier, and an accepted ACQ waits
// in a queue of four. An ABORT acts two clocks after it is taken and drains
// the queue. Every acknowledgment goes through one FIFO, so the host sees
// them in the order they were decided.
module ppy_search_command
  import ppy_pkg::*;
  import ppy_search_pkg::*;
#(
    parameter int NUM_LANES = 512,
    localparam int ACK_COUNT_W = $clog2(ACK_FIFO_DEPTH + 1),
    localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic host_search_cmd_valid,
    output logic search_host_cmd_ready,
    input  cmd_t host_search_cmd,
    output logic search_host_ack_valid,
    input  logic host_search_ack_ready,
    output ack_t search_host_ack,

    // Sequencer side
    output logic                        abort_now,
    input  logic                        sequencer_idle,
    output logic                        job_start,
    output acq_job_t                    job_head,
    input  logic                        sequencer_ack,
    input  ack_status_e                 sequencer_ack_status,
    input  logic        [ CMD_ID_W-1:0] job_cmd_id,
    input  logic        [ACQ_TAG_W-1:0] job_tag,
    output logic                        sequencer_ack_wait,

    output logic [QUEUE_COUNT_W-1:0] queue_count,
    output logic [  ACK_COUNT_W-1:0] ack_count
);

  localparam int MIN_COHERENT = NUM_LANES + 64;
  localparam int CHECK_W = FREQ_W + BIN_W;

  // ACQ check schedule, in clocks after the ACQ is taken
  localparam int STEP_W = 4;
  localparam logic [STEP_W-1:0] STEP_LAST_DOPPLER = 4'd1;
  localparam logic [STEP_W-1:0] STEP_FIRST_BYTE0 = 4'd2;
  localparam logic [STEP_W-1:0] STEP_COHERENT = 4'd6;
  localparam logic [STEP_W-1:0] STEP_FIRST_RATE = 4'd7;
  localparam logic [STEP_W-1:0] STEP_LAST_BYTE0 = 4'd8;
  localparam logic [STEP_W-1:0] STEP_SNAPSHOT = 4'd12;
  localparam logic [STEP_W-1:0] STEP_LAST_RATE = 4'd13;
  localparam logic [STEP_W-1:0] STEP_DECIDE = 4'd14;

  typedef struct packed {
    logic                          is_acq;
    logic                          is_abort;
    ack_status_e                   status;
    acq_fields_t                   fields;
    logic [DECIMATION_W-1:0]       decimation;
    logic [COHERENT_SAMPLES_W-1:0] coherent_samples;
    logic [31:0]                   snap_samples;
    logic [PHASE_SAMPLES_W-1:0]    folded_phases;
  } check_t;

  logic check1_valid_q;
  logic check2_valid_q;
  check_t check_q;
  acq_fields_t fields_in;
  ack_status_e status1;
  ack_status_e status2;
  logic [SHIFT_W-1:0] power_shift2;

  // ACQ check
  logic take;
  logic take_acq;
  logic [BIN_W-1:0] check_bins_less_q;
  logic [STEP_W-1:0] step_q;
  logic acq_check;
  logic decide;
  logic [FREQ_W-1:0] check_word;
  logic [BIN_W-1:0] check_factor;
  logic signed [CHECK_W-1:0] product_q;
  logic signed [CHECK_W-1:0] addend;
  logic signed [CHECK_W-1:0] acc_q;
  logic [FREQ_W-1:0] last_doppler_q;
  logic rate_bad_q;
  logic doppler_out;
  logic [CHECK_W-1:33] rate_high;
  logic rate_out;

  // The fields an acknowledgment of the search can set
  typedef struct packed {
    logic [15:0]         detail;
    ack_status_e         status;
    opcode_e             opcode;
    logic [CMD_ID_W-1:0] cmd_id;
  } ack_entry_t;

  ack_entry_t ack_entry_q;
  ack_entry_t ack_read_data;
  ack_entry_t ack_head;
  logic ack_fresh_q;
  logic [$clog2(ACK_FIFO_DEPTH)-1:0] ack_read_next;
  logic [$clog2(ACK_FIFO_DEPTH)-1:0] ack_read_q;
  logic [$clog2(ACK_FIFO_DEPTH)-1:0] ack_write_q;
  logic [ACK_COUNT_W-1:0] ack_count_q;
  logic ack_push;
  ack_entry_t ack_in;
  logic ack_pop;
  logic check_ack;
  logic drain_ack;
  logic sequencer_ack_taken;

  logic [$clog2(QUEUE_DEPTH)-1:0] queue_read_next;
  logic head_fresh_q;
  acq_job_t queue_head;
  acq_job_t queue_read_data;
  logic [$clog2(QUEUE_DEPTH)-1:0] queue_read_q;
  logic [$clog2(QUEUE_DEPTH)-1:0] queue_write_q;
  logic [QUEUE_COUNT_W-1:0] queue_count_q;
  logic queue_push;
  logic queue_pop;
  acq_job_t job_in;
  logic abort_drain_q;
  logic abort_drain_next;
  logic [ACK_COUNT_W-1:0] ack_count_next;

  // Field decode
  always_comb begin
    fields_in = '0;
    fields_in.cmd_id = host_search_cmd.cmd_id;
    fields_in.tag = host_search_cmd.args[0][15:0];
    fields_in.desc = host_search_cmd.desc;
    fields_in.desc_index = host_search_cmd.args[0][18:16];
    fields_in.code_slot = host_search_cmd.args[0][27:20];
    fields_in.spc_log = host_search_cmd.args[0][29:28];
    fields_in.fold_log = host_search_cmd.args[0][31:30];
    fields_in.code_len = host_search_cmd.args[1][13:0];
    fields_in.nnc = host_search_cmd.args[1][23:16];
    fields_in.tcoh = host_search_cmd.args[1][31:24];
    fields_in.first_doppler = host_search_cmd.args[2];
    fields_in.step_doppler = host_search_cmd.args[3];
    fields_in.bin_count = host_search_cmd.args[4][7:0];
    fields_in.sideband = host_search_cmd.args[4][8];
    fields_in.reuse = host_search_cmd.args[4][9];
    fields_in.window = host_search_cmd.args[4][10];
    fields_in.window_start = host_search_cmd.args[5][13:0];
    fields_in.window_length = host_search_cmd.args[5][29:16];
  end

  // First stage, the checks that need no product
  always_comb begin
    logic [SPC_IN_W-1:0] spc_in;
    logic [2:0] spc_mask;
    logic [2:0] fold_mask;
    logic [19:0] code_end;
    spc_in = fields_in.desc.samples_per_chip;
    spc_mask = 3'((1 << fields_in.spc_log) - 1);
    fold_mask = 3'((1 << fields_in.fold_log) - 1);
    code_end = {fields_in.code_slot, 11'b0} + 20'(fields_in.code_len);
    // Code 3 names no spc or fold, so it is refused before the descriptor is tested
    if (fields_in.spc_log == 2'd3 || fields_in.fold_log == 2'd3) status1 = ACK_BAD_SEARCH;
    else if (spc_in == '0 || (spc_in[2:0] & spc_mask) != '0) status1 = ACK_BAD_DESCRIPTOR;
    else if (fields_in.code_len == '0 || code_end > 20'd524288) status1 = ACK_BAD_CODE;
    else if ((fields_in.code_len[2:0] & fold_mask) != '0 ||
             fields_in.bin_count == '0 || fields_in.nnc == '0 ||
             (fields_in.sideband && fields_in.spc_log != 2'd2) ||
             (fields_in.window && (fields_in.window_start >= fields_in.code_len ||
              fields_in.window_length == '0 ||
              (16'(fields_in.window_length) << fields_in.fold_log) > 16'(fields_in.code_len))))
      status1 = ACK_BAD_SEARCH;
    else if (fields_in.tcoh == '0) status1 = ACK_BAD_TCOH;
    else status1 = ACK_OK;
  end

  assign take = host_search_cmd_valid && search_host_cmd_ready;
  assign take_acq = take && host_search_cmd.opcode == OP_ACQ;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check1_valid_q <= 1'b0;
      check2_valid_q <= 1'b0;
    end else begin
      check1_valid_q <= take;
      check2_valid_q <= check1_valid_q;
    end
  end

  // Check register, shared by all stages
  always_ff @(posedge clk) begin
    if (take) begin
      check_q.is_acq <= host_search_cmd.opcode == OP_ACQ;
      check_q.is_abort <= host_search_cmd.opcode == OP_ABORT;
      check_q.status <= (host_search_cmd.opcode == OP_ACQ) ? status1 :
          (host_search_cmd.opcode == OP_ABORT) ? ACK_OK : ACK_BAD_OPCODE;
      check_q.fields <= fields_in;
      check_q.decimation <= DECIMATION_W'(fields_in.desc.samples_per_chip >> fields_in.spc_log);
      check_q.folded_phases <= PHASE_SAMPLES_W'((18'(fields_in.code_len) << fields_in.spc_log)
          >> fields_in.fold_log);
      check_bins_less_q <= fields_in.bin_count - 1'b1;
    end
    if (step_q == STEP_FIRST_RATE) check_q.coherent_samples <= product_q[COHERENT_SAMPLES_W-1:0];
    if (step_q == STEP_LAST_RATE) check_q.snap_samples <= product_q[31:0];
  end

  // ACQ check
  //
  // We register each 32 x 8 product and add it in the next clock to meet the
  // timing budget. A Doppler word times the ratio is formed a byte of the
  // ratio at a time, each byte's product added to the sum so far shifted
  // right by 8, so the code Doppler ends up in the upper 32 bits of the
  // accumulator. Products by clock after the ACQ is taken:
  //   1        step x (bins - 1)
  //   2 to 5   first x ratio, first + step x (bins - 1) added in clock 2
  //   6        T = (len << log2 s) x tcoh
  //   7        D x code Doppler of the first bin
  //   8 to 11  last x ratio
  //   12       N = T x nnc
  //   13       D x code Doppler of the last bin
  //   14       decision
  assign acq_check = step_q != '0;
  assign decide = step_q == STEP_DECIDE;

  // Product operands
  always_comb begin
    logic [1:0] byte_index;
    logic [FREQ_W-1:0] ratio;
    ratio = check_q.fields.desc.carrier_ratio;
    byte_index = 2'(step_q - ((step_q < STEP_LAST_BYTE0) ? STEP_FIRST_BYTE0 : STEP_LAST_BYTE0));
    case (step_q)
      STEP_LAST_DOPPLER: begin
        check_word   = check_q.fields.step_doppler;
        check_factor = check_bins_less_q;
      end
      STEP_COHERENT: begin
        check_word   = FREQ_W'(check_q.fields.code_len) << check_q.fields.spc_log;
        check_factor = check_q.fields.tcoh;
      end
      STEP_FIRST_RATE, STEP_LAST_RATE: begin
        check_word   = acc_q[8+:FREQ_W];
        check_factor = BIN_W'(check_q.decimation);
      end
      STEP_SNAPSHOT: begin
        check_word   = FREQ_W'(check_q.coherent_samples);
        check_factor = check_q.fields.nnc;
      end
      default: begin
        check_word   = (step_q < STEP_LAST_BYTE0) ? check_q.fields.first_doppler : last_doppler_q;
        check_factor = ratio[8*byte_index+:8];
      end
    endcase
  end

  // Accumulator addend
  always_comb begin
    if (step_q == STEP_FIRST_BYTE0) addend = CHECK_W'(signed'(check_q.fields.first_doppler));
    else if (step_q == STEP_FIRST_BYTE0 + 1'b1 || step_q == STEP_LAST_BYTE0 + 1'b1) addend = '0;
    else addend = acc_q >>> 8;
  end

  // Range tests
  //
  // The last bin's Doppler word is tested in clock 3, the first rate in clock
  // 8 and the last rate in the decision. We add 2^32 / s to bits 30 and up of
  // the rate product only, because the bits below cannot change the test.
  assign doppler_out = !(&acc_q[CHECK_W-1:FREQ_W-1] || !(|acc_q[CHECK_W-1:FREQ_W-1]));
  assign rate_high = (CHECK_W - 33)'((product_q[CHECK_W-1:30] +
      (CHECK_W - 30)'(3'd4 >> check_q.fields.spc_log)) >> 3);
  assign rate_out = rate_high != '0;

  always_ff @(posedge clk) begin
    product_q <= signed'(check_word) * signed'({1'b0, check_factor});
    acc_q <= addend + product_q;
    if (step_q == STEP_FIRST_BYTE0 + 1'b1) begin
      last_doppler_q <= acc_q[FREQ_W-1:0];
      rate_bad_q <= doppler_out;
    end
    if (step_q == STEP_LAST_BYTE0) rate_bad_q <= rate_bad_q || rate_out;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_q <= '0;
    else if (take_acq) step_q <= STEP_LAST_DOPPLER;
    else if (decide) step_q <= '0;
    else if (acq_check) step_q <= step_q + 1'b1;
  end

  // Decision, with the checks in the order of the specification. An ABORT or
  // an unknown opcode is decided after the second stage.
  always_comb begin
    if (check_q.status != ACK_OK || !check_q.is_acq) status2 = check_q.status;
    else if (check_q.coherent_samples < COHERENT_SAMPLES_W'(MIN_COHERENT)) status2 = ACK_BAD_TCOH;
    else if (check_q.snap_samples > 32'(MAX_SNAP_SAMPLES)) status2 = ACK_BAD_SEARCH;
    else if (rate_bad_q || rate_out) status2 = ACK_BAD_RATE;
    else if (queue_count_q == QUEUE_COUNT_W'(QUEUE_DEPTH)) status2 = ACK_BUSY;
    else status2 = ACK_OK;
  end

  // Power shift from the bit length of T
  always_comb begin
    int length;
    length = 0;
    for (int bit_index = 0; bit_index < COHERENT_SAMPLES_W; bit_index++) begin
      if (check_q.coherent_samples[bit_index]) length = bit_index + 1;
    end
    power_shift2 = (length / 2 >= 1) ? SHIFT_W'(length / 2 - 1) : '0;
  end

  always_comb begin
    job_in = '0;
    job_in.fields = check_q.fields;
    job_in.decimation = check_q.decimation;
    job_in.coherent_samples = check_q.coherent_samples;
    job_in.snap_samples = SNAP_SAMPLES_W'(check_q.snap_samples);
    job_in.folded_phases = check_q.folded_phases;
    job_in.first_phase = check_q.fields.window ?
        PHASE_SAMPLES_W'(check_q.fields.window_start) << check_q.fields.spc_log : '0;
    job_in.searched_phases = check_q.fields.window ?
        PHASE_SAMPLES_W'(check_q.fields.window_length) << check_q.fields.spc_log :
        check_q.folded_phases;
    job_in.power_shift = power_shift2;
  end

  assign abort_now = check2_valid_q && check_q.is_abort;
  assign queue_push = decide && status2 == ACK_OK;

  // Command ready
  //
  // The ready is a flop, so we form it from the next values of its terms. It
  // also waits for room for the most acknowledgments one command can cause
  // (an ABORT with a full queue).
  assign abort_drain_next = abort_now || (abort_drain_q && !(queue_count_q == '0 ||
      (queue_count_q == QUEUE_COUNT_W'(1) && queue_pop)));
  assign ack_count_next = ack_count_q + ACK_COUNT_W'(ack_push) - ACK_COUNT_W'(ack_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_host_cmd_ready <= 1'b1;
    end else begin
      search_host_cmd_ready <= !take && !check1_valid_q && !(acq_check && !decide) &&
          !abort_drain_next && ack_count_next <= ACK_COUNT_W'(1);
    end
  end

  // Acknowledgments
  function automatic ack_t make_ack(logic [CMD_ID_W-1:0] cmd_id, opcode_e opcode,
                                    ack_status_e status, logic [15:0] detail);
    ack_t ack;
    ack = '0;
    ack.cmd_id = cmd_id;
    ack.opcode = opcode;
    ack.status = status;
    ack.detail = detail;
    return ack;
  endfunction

  // Check result first, then queue drain, then sequencer
  //
  // The sequencer holds its acknowledgment until it gets in. The check result
  // always finds room, because at most one entry was in use when the command
  // was taken and the sequencer adds at most one for each ACQ running or
  // queued, five in all.
  assign check_ack = (check2_valid_q && !check_q.is_acq) || (decide && status2 != ACK_OK);
  assign drain_ack = abort_drain_q && queue_count_q != '0;
  assign sequencer_ack_taken = sequencer_ack && !check_ack && !drain_ack &&
      ack_count_q != ACK_COUNT_W'(ACK_FIFO_DEPTH);
  assign sequencer_ack_wait = sequencer_ack && !sequencer_ack_taken;

  always_comb begin
    ack_push = 1'b0;
    ack_in   = '0;
    if (check_ack) begin
      ack_push = 1'b1;
      ack_in = '{
          cmd_id: check_q.fields.cmd_id,
          opcode: check_q.is_abort ? OP_ABORT : OP_ACQ,
          status: status2,
          detail: check_q.is_abort ? 16'h0 : check_q.fields.tag
      };
      if (check_q.status == ACK_BAD_OPCODE) ack_in.opcode = OP_NOP;
    end else if (drain_ack) begin
      ack_push = 1'b1;
      ack_in = '{
          cmd_id: queue_head.fields.cmd_id,
          opcode: OP_ACQ,
          status: ACK_ABORTED,
          detail: queue_head.fields.tag
      };
    end else if (sequencer_ack_taken) begin
      ack_push = 1'b1;
      ack_in = '{
          cmd_id: job_cmd_id,
          opcode: OP_ACQ,
          status: sequencer_ack_status,
          detail: job_tag
      };
    end
  end

  // The head of the FIFO moves into an output register, so the port is
  // driven from flops
  assign ack_pop   = ack_count_q != '0 && (!search_host_ack_valid || host_search_ack_ready);
  assign ack_count = ack_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_read_q <= '0;
      ack_write_q <= '0;
      ack_count_q <= '0;
      search_host_ack_valid <= 1'b0;
    end else begin
      if (ack_push) ack_write_q <= ack_write_q + 1'b1;
      if (ack_pop) ack_read_q <= ack_read_q + 1'b1;
      ack_count_q <= ack_count_next;
      if (ack_pop) search_host_ack_valid <= 1'b1;
      else if (host_search_ack_ready) search_host_ack_valid <= 1'b0;
    end
  end

  // The FIFO is a RAM read every clock at the next head, like the queue. A
  // head written in the clock before comes from a copy of that entry.
  assign ack_read_next = ack_read_q + ($clog2(ACK_FIFO_DEPTH))'(ack_pop);

  ppy_ram_1r1w #(
      .DEPTH       (ACK_FIFO_DEPTH),
      .WIDTH       ($bits(ack_entry_t)),
      .SMALL_MACROS(1'b1)
  ) u_acks (
      .clk       (clk),
      .write_en  (ack_push),
      .write_addr(ack_write_q),
      .write_data(ack_in),
      .read_en   (1'b1),
      .read_addr (ack_read_next),
      .read_data (ack_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ack_fresh_q <= 1'b0;
    else ack_fresh_q <= ack_push && ack_write_q == ack_read_next;
  end

  always_ff @(posedge clk) begin
    ack_entry_q <= ack_in;
  end

  assign ack_head = ack_fresh_q ? ack_entry_q : ack_read_data;

  always_ff @(posedge clk) begin
    if (ack_pop)
      search_host_ack <= make_ack(
          ack_head.cmd_id, ack_head.opcode, ack_head.status, ack_head.detail
      );
  end

  // Queue
  assign job_start = sequencer_idle && queue_count_q != '0 && !abort_drain_q;
  assign queue_pop = (drain_ack && !check_ack) || job_start;
  assign job_head = queue_head;
  assign queue_count = queue_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
      abort_drain_q <= 1'b0;
    end else begin
      if (queue_push) queue_write_q <= queue_write_q + 1'b1;
      if (queue_pop) queue_read_q <= queue_read_q + 1'b1;
      queue_count_q <= queue_count_q + QUEUE_COUNT_W'(queue_push) - QUEUE_COUNT_W'(queue_pop);
      abort_drain_q <= abort_drain_next;
    end
  end

  // The queue is a RAM that is read every clock at the next head, so the
  // head is there in the clock it is needed. A head written in the clock
  // before comes from the check register instead, because the RAM then still
  // returns the old word. The check register is never reloaded in a push
  // clock, so it still holds that job.
  assign queue_read_next = queue_read_q + ($clog2(QUEUE_DEPTH))'(queue_pop);

  ppy_ram_1r1w #(
      .DEPTH       (QUEUE_DEPTH),
      .WIDTH       ($bits(acq_job_t)),
      .SMALL_MACROS(1'b1)
  ) u_queue (
      .clk       (clk),
      .write_en  (queue_push),
      .write_addr(queue_write_q),
      .write_data(job_in),
      .read_en   (1'b1),
      .read_addr (queue_read_next),
      .read_data (queue_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_fresh_q <= 1'b0;
    else head_fresh_q <= queue_push && queue_write_q == queue_read_next;
  end

  assign queue_head = head_fresh_q ? job_in : queue_read_data;

endmodule
