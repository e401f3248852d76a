// cover points of the test plan, sampled from what the environment sees at the block's ports
class rfdr_coverage;
  static rfdr_coverage single;

  int unsigned lanes;
  int unsigned length;
  logic [2:0] alignment;
  logic [7:0] status;
  bit durable;
  int unsigned in_flight;
  int unsigned cause;
  bit closed;
  int unsigned cut_state;
  int unsigned fault;

  typedef enum int unsigned {
    CutIdle,
    CutProgram,
    CutErase
  } cut_state_e;

  typedef enum int unsigned {
    FaultProgram,
    FaultErase,
    FaultHeaderSingle,
    FaultHeaderDouble,
    FaultTrailer,
    FaultHostRead,
    FaultHostWrite,
    FaultLaneRead
  } fault_e;

  covergroup mode_cg;
    mode_lanes: coverpoint lanes {bins count[] = {[1 : 4]};}
  endgroup

  covergroup append_cg;
    append_length: coverpoint length {
      bins empty = {0};
      bins below_beat = {[1 : 7]};
      bins short_records = {[8 : 255]};
      bins mid_records = {[256 : 4095]};
      bins unit_body = {4096};
      bins long_records = {[4097 : 65534]};
      bins largest = {65535};
    }
    host_alignment: coverpoint alignment {bins offset[] = {[0 : 7]};}
  endgroup

  covergroup status_cg;
    completion_status: coverpoint status {
      bins ok = {StsOk};
      bins reserved_type = {StsReservedType};
      bins read_error = {StsReadError};
      bins media_error = {StsMediaError};
      bins not_quiesced = {StsNotQuiesced};
      bins bad_mode = {StsBadMode};
      bins write_error = {StsWriteError};
      bins bad_opcode = {StsBadOpcode};
    }
  endgroup

  covergroup barrier_cg;
    barrier_kind: coverpoint durable {
      bins lazy = {0};
      bins durable = {1};
    }
    barriers_in_flight: coverpoint in_flight {bins sixteen = {[16 : $]};}
  endgroup

  covergroup ring_cg;
    completion_ring_full: coverpoint 1'b1 {bins full = {1};}
  endgroup

  covergroup gap_cg;
    gap_cause: coverpoint cause {bins cause[] = {[1 : 5]};}
    gap_closed: coverpoint closed {
      bins open = {0};
      bins closed = {1};
    }
    gap_cause_closed: cross gap_cause, gap_closed;
  endgroup

  covergroup cut_cg;
    power_cut: coverpoint cut_state {
      bins idle = {CutIdle};
      bins programming = {CutProgram};
      bins erase = {CutErase};
    }
  endgroup

  covergroup fault_cg;
    injected_fault: coverpoint fault {
      bins program_fail = {FaultProgram};
      bins erase_fail = {FaultErase};
      bins header_single_flip = {FaultHeaderSingle};
      bins header_double_flip = {FaultHeaderDouble};
      bins trailer_flip = {FaultTrailer};
      bins host_read_error = {FaultHostRead};
      bins host_write_error = {FaultHostWrite};
      bins lane_read_fail = {FaultLaneRead};
    }
  endgroup

  function new();
    mode_cg = new();
    append_cg = new();
    status_cg = new();
    barrier_cg = new();
    ring_cg = new();
    gap_cg = new();
    cut_cg = new();
    fault_cg = new();
  endfunction

  static function rfdr_coverage get();
    if (single == null) single = new();
    return single;
  endfunction

  function void mode(int unsigned lane_count);
    lanes = lane_count;
    mode_cg.sample();
  endfunction

  function void append(int unsigned payload_length, addr_t address);
    length = payload_length;
    alignment = address[2:0];
    append_cg.sample();
  endfunction

  function void completion(logic [7:0] code);
    status = code;
    status_cg.sample();
  endfunction

  function void barrier(bit is_durable, int unsigned pending);
    durable = is_durable;
    in_flight = pending;
    barrier_cg.sample();
  endfunction

  function void ring_full();
    ring_cg.sample();
  endfunction

  function void gap(int unsigned gap_cause, bit is_closed);
    cause = gap_cause;
    closed = is_closed;
    gap_cg.sample();
  endfunction

  function void cut(bit programming, bit erasing);
    cut_state = erasing ? CutErase : programming ? CutProgram : CutIdle;
    cut_cg.sample();
  endfunction

  function void injected(fault_e kind);
    fault = kind;
    fault_cg.sample();
  endfunction
endclass
