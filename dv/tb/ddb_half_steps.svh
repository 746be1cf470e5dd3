localparam fold_fmt_e HALF_FORMATS[2] = '{FOLD_BF16, FOLD_F16};

function automatic op_e half_sum_op(fold_fmt_e fmt);
  return (fmt == FOLD_BF16) ? OP_BADD : OP_HADD;
endfunction

function automatic op_e half_max_op(fold_fmt_e fmt);
  return (fmt == FOLD_BF16) ? OP_BMAX : OP_HMAX;
endfunction

function automatic fold_fmt_e half_fmt(op_e op);
  return (op inside {OP_BADD, OP_BMAX}) ? FOLD_BF16 : FOLD_F16;
endfunction

// a value of the format in bits [15:0], with random bits above it
function automatic logic [DATA_W-1:0] half_operand(logic [15:0] value);
  return {$urandom, 16'($urandom), value};
endfunction

// maxima operands: infinities, zeros, subnormals, random values and now and then a NaN
function automatic logic [15:0] half_random(fold_fmt_e fmt);
  logic [15:0] inf = (fmt == FOLD_BF16) ? 16'h7f80 : 16'h7c00;
  logic [15:0] value = 16'($urandom);
  case ($urandom % 16)
    0: return inf;
    1: return inf | 16'h8000;
    2: return 16'h0000;
    3: return 16'h8000;
    4: return (fmt == FOLD_BF16) ? {1'($urandom), 8'h00, 7'($urandom)} : {1'($urandom), 5'h00, 10'($urandom)};
    5:
    if ($urandom % 4 == 0)
      return (fmt == FOLD_BF16) ? {1'($urandom), 8'hff, 7'($urandom_range(127, 1))} :
                                  {1'($urandom), 5'h1f, 10'($urandom_range(1023, 1))};
    default: ;
  endcase
  if (ddb_model::half_is_nan(value, fmt)) value[14] = 1'b0;
  return value;
endfunction

class half_case;
  string       name;
  fold_fmt_e   fmt;
  logic [63:0] mask;
  logic [15:0] expected;
  logic [15:0] operand[64];
endclass

half_case half_cases[$];

// generated sums and maxima

task automatic load_half_cases();
  string path = "dv/tests/cases/half_hub1_cases.txt";
  int fd;
  if (half_cases.size() > 0) return;
  env.check(NUM_MEMBERS == 64, "the generated cases are for 64 member slots");
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "FAIL %s: cannot open %s", test_name, path);
  while (!$feof(fd)) begin
    string line;
    string fmt;
    half_case entry;
    int offset;
    void'($fgets(line, fd));
    if (line.len() < 32 || line[0] == "#") continue;
    entry = new();
    void'($sscanf(line, "%s %s %h %h", entry.name, fmt, entry.mask, entry.expected));
    entry.fmt = (fmt == "bf16") ? FOLD_BF16 : FOLD_F16;
    offset = entry.name.len() + fmt.len() + 24;
    for (int i = 0; i < 64; i++) begin
      void'($sscanf(line.substr(offset, offset + 3), "%h", entry.operand[i]));
      offset += 5;
    end
    half_cases.push_back(entry);
  end
  $fclose(fd);
endtask

function automatic half_case find_half_case(string name, fold_fmt_e fmt, int index);
  int seen = 0;
  foreach (half_cases[i])
    if (half_cases[i].name == name && half_cases[i].fmt == fmt) begin
      if (seen == index) return half_cases[i];
      seen++;
    end
  $fatal(1, "FAIL %s: no case %s %s %0d", test_name, name, fmt.name(), index);
  return null;
endfunction

function automatic int count_half_cases(string name, fold_fmt_e fmt);
  int count = 0;
  foreach (half_cases[i]) count += (half_cases[i].name == name && half_cases[i].fmt == fmt);
  return count;
endfunction
