// Register map and command encodings

localparam bit [15:0] RegId = 16'h0000;
localparam bit [15:0] RegVersion = 16'h0004;
localparam bit [15:0] RegParams = 16'h0008;
localparam bit [15:0] RegCtrl = 16'h0010;
localparam bit [15:0] RegStatus = 16'h0014;
localparam bit [15:0] RegSampleTimeLo = 16'h0018;
localparam bit [15:0] RegSampleTimeHi = 16'h001c;
localparam bit [15:0] RegIrqStatus = 16'h0020;
localparam bit [15:0] RegIrqMask = 16'h0024;
localparam bit [15:0] RegCmdArg0 = 16'h0030;
localparam bit [15:0] RegCmdPush = 16'h0048;
localparam bit [15:0] RegCmdStatus = 16'h004c;
localparam bit [15:0] RegRingBaseLo = 16'h0060;
localparam bit [15:0] RegRingBaseHi = 16'h0064;
localparam bit [15:0] RegRingSizeLog2 = 16'h0068;
localparam bit [15:0] RegRingDone = 16'h006c;
localparam bit [15:0] RegRingRead = 16'h0070;
localparam bit [15:0] RegRingWatermark = 16'h0074;
localparam bit [15:0] RegDropCount = 16'h0078;
localparam bit [15:0] RegRingCtrl = 16'h007c;
localparam bit [15:0] RegBlockClocks = 16'h0088;
localparam bit [15:0] RegCodeAddr = 16'h0090;
localparam bit [15:0] RegCodeDataLo = 16'h0094;
localparam bit [15:0] RegCodeDataHi = 16'h0098;
localparam bit [15:0] RegBocMaskLo = 16'h00a0;
localparam bit [15:0] RegBocMaskHi = 16'h00a4;
localparam bit [15:0] RegDescBase = 16'h0100;

localparam bit [31:0] IdValue = 32'h5050_5942;
localparam bit [31:0] VersionValue = 32'h0001_0000;

localparam int StatusQueueOverflow = 0;
localparam int StatusWriteError = 1;

localparam int IrqCmdRejected = 1;
localparam int IrqQueueOverflow = 2;
localparam int IrqWriteError = 3;
localparam int IrqRecordDrop = 4;

localparam bit [1:0] RespOkay = 2'b00;
localparam bit [1:0] RespSlvErr = 2'b10;

localparam real SampleRateHz = 40.92e6;
localparam real TwoTo32 = 4294967296.0;

function automatic bit [31:0] desc_addr(int index, int word);
  return RegDescBase + 16'(32 * index + 4 * word);
endfunction

// Record header fields
function automatic int record_type(bit [511:0] record);
  return int'(record[7:0]);
endfunction

function automatic int record_channel(bit [511:0] record);
  return int'(record[15:8]);
endfunction

function automatic int record_generation(bit [511:0] record);
  return int'(record[31:16]);
endfunction

function automatic int unsigned record_seq(bit [511:0] record);
  return record[63:32];
endfunction

function automatic longint unsigned record_time(bit [511:0] record);
  return 64'(record[111:64]);
endfunction

function automatic int record_flags(bit [511:0] record);
  return int'(record[127:112]);
endfunction

function automatic bit [63:0] record_beat(bit [511:0] record, int beat);
  return record[64*beat+:64];
endfunction

function automatic string type_name(int kind);
  record_type_e value = record_type_e'(kind);
  string name = value.name();
  return name.len() > 0 ? name : $sformatf("type %h", kind);
endfunction

function automatic string status_name(int status);
  ack_status_e value = ack_status_e'(status);
  string name = value.name();
  return name.len() > 0 ? name : $sformatf("status %h", status);
endfunction

function automatic string record_name(bit [511:0] record);
  return $sformatf(
      "%s ch %0d gen %0d seq %0d t %0d",
      type_name(
          record_type(record)
      ),
      record_channel(
          record
      ),
      record_generation(
          record
      ),
      record_seq(
          record
      ),
      record_time(
          record
      )
  );
endfunction

// Power of one correlator tap in a DUMP, tap 0 very early to 4 very late
function automatic real tap_power(bit [511:0] record, int tap);
  bit [63:0] beat = record[64*(2+tap)+:64];
  real i = real'($signed(beat[31:0]));
  real q = real'($signed(beat[63:32]));
  return i * i + q * q;
endfunction

function automatic bit [31:0] hz_to_word(real hz);
  real word = hz / SampleRateHz * TwoTo32;
  longint rounded = longint'(word);
  return rounded[31:0];
endfunction
