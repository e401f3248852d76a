typedef byte unsigned bytes_t[$];

class rfdr_log;
  static int unsigned errors;
  static string first_error = "";
  static int unsigned check_errors[string];
  static bit verbose;
  static virtual rfdr_sys_if sys;

  static function longint unsigned now();
    return sys.cycle;
  endfunction

  // a named check is counted apart, so that a known issue can waive that check alone
  static function void error(string msg, string check = "");
    errors++;
    if (check != "") check_errors[check]++;
    if (errors == 1) first_error = msg;
    if (errors <= 20) $display("[%0d] ERROR %s", sys.cycle, msg);
  endfunction

  static function void info(string msg);
    $display("[%0d] %s", sys.cycle, msg);
  endfunction

  static function void debug(string msg);
    if (verbose) $display("[%0d] %s", sys.cycle, msg);
  endfunction
endclass

// xorshift64* so that every model owns its stream and a change in one leaves the others alone
class rfdr_rand;
  bit [63:0] state;

  function new(longint unsigned seed, int unsigned stream);
    state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'(stream) * 64'hBF58_476D_1CE4_E5B9 + 64'h1234_5678;
    if (state == 0) state = 64'h1;
    repeat (4) void'(next());
  endfunction

  function bit [31:0] next();
    bit [63:0] product;
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    product = state * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  // inclusive range
  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + next() % (high - low + 1);
  endfunction

  function bit percent(int unsigned pct);
    return (next() % 100) < pct;
  endfunction

  function bit permille(int unsigned pm);
    return (next() % 1000) < pm;
  endfunction
endclass

// log format helpers

function automatic bytes_t rfdr_header_bytes(logic [3:0] stream, logic [3:0] rtype,
                                             logic [15:0] len, logic [31:0] lsn);
  bytes_t header;
  logic [55:0] fields;
  fields = {lsn, len, stream, rtype};
  for (int i = 0; i < 7; i++) header.push_back(fields[8*i+:8]);
  header.push_back(secded_check(fields));
  return header;
endfunction

function automatic logic [31:0] rfdr_le32(const ref bytes_t data, input int unsigned offset);
  return {data[offset+3], data[offset+2], data[offset+1], data[offset]};
endfunction

function automatic string rfdr_status_name(logic [7:0] status);
  case (status)
    StsOk: return "OK";
    StsReservedType: return "RESERVED_TYPE";
    StsReadError: return "READ_ERROR";
    StsMediaError: return "MEDIA_ERROR";
    StsNotQuiesced: return "NOT_QUIESCED";
    StsBadMode: return "BAD_MODE";
    StsWriteError: return "WRITE_ERROR";
    StsBadOpcode: return "BAD_OPCODE";
    StsNoGeneration: return "NO_GENERATION";
    default: return $sformatf("0x%02x", status);
  endcase
endfunction

function automatic bit rfdr_lsn_before(logic [31:0] a, logic [31:0] b);
  return $signed(a - b) < 0;
endfunction
