package mgz_demap_pkg;

  // Class 2 works on 34-bit two's complement words, added modulo 2^34, whose
  // true values always fit. A sum can be split into its lower 17 bits, with
  // their carries, and its upper bits a stage later.
  localparam int unsigned METRIC_W = 34;
  localparam int unsigned SPLIT_W = METRIC_W / 2;
  localparam int unsigned UPPER_W = METRIC_W - SPLIT_W;
  localparam int unsigned PARTS = 8;
  localparam int unsigned LOWER_SUM_W = SPLIT_W + $clog2(PARTS + 1);
  localparam int unsigned FACTOR_W = 9;

  // Class 2 has 16 slots on each side, the rows and the columns, and its
  // stages are counted from the demapper's input stage.
  localparam int unsigned LEVELS = 16;
  localparam int unsigned HALF_LEVELS = LEVELS / 2;
  localparam int unsigned BASIS_W = 12;
  localparam int unsigned SCALED_W = mgz_pkg::IQ_W + mgz_pkg::CSI_W;
  localparam int unsigned SCALED_PIECES = 4;
  localparam int unsigned SCALED_PIECE_W = SCALED_W / SCALED_PIECES;
  localparam int unsigned TERM_W = SCALED_PIECE_W + BASIS_W + 1;
  localparam int unsigned COEF_W = 32;
  localparam int unsigned CURVE_W = 31;
  localparam int unsigned ODD_W = 29;
  localparam int unsigned ST_PROJECT = 1;
  localparam int unsigned ST_COEF = 2;
  localparam int unsigned ST_LINEAR = 3;
  localparam int unsigned ST_KEY_LOWER = 4;
  localparam int unsigned ST_KEY = 5;
  localparam int unsigned ST_COUNT = 6;
  localparam int unsigned ST_BASE = 7;
  localparam int unsigned ST_METRIC = 8;
  localparam int unsigned ST_PAIR = 9;
  localparam int unsigned ST_QUAD = 10;

  // h - 1, with h = bits / 2 bits per axis
  typedef logic [1:0] half_t;

  typedef logic [METRIC_W-1:0] word_t;
  typedef logic [PARTS-1:0][METRIC_W-1:0] parts_t;
  typedef logic [LOWER_SUM_W-1:0] lower_sum_t;
  typedef logic [UPPER_W-1:0] upper_t;
  typedef logic [LOWER_SUM_W-SPLIT_W-1:0] carry_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } carry_save_t;

  function automatic word_t sum_parts(parts_t words);
    word_t sum;
    sum = '0;
    for (int k = 0; k < PARTS; k++) begin
      sum = sum + words[k];
    end
    return sum;
  endfunction

  // value times a constant as a sum and a carry word of its signed powers of
  // two, where each negative power is taken as its complement; the ones that
  // complete the negation are left to the reader of the words
  function automatic carry_save_t multiple_terms(word_t value, int factor);
    word_t terms[4];
    int rest;
    int count;
    carry_save_t first;
    terms = '{default: '0};
    count = 0;
    rest  = factor;
    for (int k = 0; k < FACTOR_W; k++) begin
      if ((rest & 3) == 1) begin
        terms[count] = value << k;
        count = count + 1;
        rest = rest - 1;
      end else if ((rest & 3) == 3) begin
        terms[count] = ~(value << k);
        count = count + 1;
        rest = rest + 1;
      end
      rest = rest >>> 1;
    end
    first = compress(terms[0], terms[1], terms[2]);
    if (count > 3) begin
      return compress(first.sum, first.carry, terms[3]);
    end
    return first;
  endfunction

  function automatic carry_save_t compress(word_t first, word_t second, word_t third);
    compress.sum   = first ^ second ^ third;
    compress.carry = ((first & second) | (first & third) | (second & third)) << 1;
  endfunction

  // the ones that multiple_terms leaves out
  function automatic int multiple_ones(int factor);
    int rest;
    int ones;
    ones = 0;
    rest = factor;
    for (int k = 0; k < FACTOR_W; k++) begin
      if ((rest & 3) == 3) begin
        ones = ones + 1;
        rest = rest + 1;
      end else if ((rest & 3) == 1) begin
        rest = rest - 1;
      end
      rest = rest >>> 1;
    end
    return ones;
  endfunction

  // an upper half back in its place in a word
  function automatic word_t upper_word(upper_t upper);
    return {upper, SPLIT_W'(0)};
  endfunction

  // the lower half of a sum with its carries, and the upper half given the
  // carries of the lower one
  function automatic lower_sum_t lower_sum(parts_t words);
    lower_sum_t sum;
    sum = '0;
    for (int k = 0; k < PARTS; k++) begin
      sum = sum + lower_sum_t'(words[k][SPLIT_W-1:0]);
    end
    return sum;
  endfunction

  function automatic upper_t upper_sum(parts_t words, carry_t carry);
    upper_t sum;
    sum = upper_t'(carry);
    for (int k = 0; k < PARTS; k++) begin
      sum = sum + upper_t'(words[k] >> SPLIT_W);
    end
    return sum;
  endfunction

  // a sum and a carry word of multiple_terms added, with its ones
  function automatic word_t resolve(carry_save_t words, int factor);
    int ones;
    ones = multiple_ones(factor);
    return words.sum + words.carry + word_t'(ones);
  endfunction

endpackage
