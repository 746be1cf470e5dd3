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
