// GF(2^8) arithmetic and row geometry of the table codec
package dct_rs_pkg;

  // Field
  localparam int SYMBOL_WIDTH = 8;
  localparam int FIELD_ORDER = 255;
  localparam logic [SYMBOL_WIDTH-1:0] FIELD_POLY_LOW = 8'h1d;

  // Row geometry
  localparam int SLOT_WIDTH = SYMBOL_WIDTH + 1;
  localparam int CHECK_SYMBOLS = 3;
  localparam int CODEC_ROW_SLOTS = 28;
  localparam int CODEC_ROW_WIDTH = 256;

  // Decoder pipeline depth, row in to result out
  localparam int DEC_LATENCY = 2;

  typedef logic [SYMBOL_WIDTH-1:0] symbol_t;

  function automatic symbol_t gf_xtime(input symbol_t value);
    return {value[SYMBOL_WIDTH-2:0], 1'b0} ^ (value[SYMBOL_WIDTH-1] ? FIELD_POLY_LOW : '0);
  endfunction

  // With a constant operand this folds to a fixed XOR matrix.
  function automatic symbol_t gf_mul(input symbol_t left, input symbol_t right);
    symbol_t product;
    symbol_t shifted;
    product = '0;
    shifted = left;
    for (int bit_index = 0; bit_index < SYMBOL_WIDTH; bit_index++) begin
      if (right[bit_index]) product = product ^ shifted;
      shifted = gf_xtime(shifted);
    end
    return product;
  endfunction

  // Elaboration-time only
  function automatic symbol_t gf_alpha_power(input int exponent);
    symbol_t power;
    power = 8'h01;
    for (int step = 0; step < exponent % FIELD_ORDER; step++) begin
      power = gf_xtime(power);
    end
    return power;
  endfunction

  // Log table, built at elaboration by walking the powers of alpha. Entry 0 has no
  // logarithm and reads as 0, so users must test for a zero operand themselves.
  typedef logic [255:0][SYMBOL_WIDTH-1:0] gf_table_t;

  function automatic gf_table_t gf_log_build();
    gf_table_t table_value;
    symbol_t   power;
    table_value = '0;
    power = 8'h01;
    for (int exponent = 0; exponent < FIELD_ORDER; exponent++) begin
      table_value[power] = SYMBOL_WIDTH'(exponent);
      power = gf_xtime(power);
    end
    return table_value;
  endfunction

  localparam gf_table_t GF_LOG = gf_log_build();

  // Generator (x - a^0)(x - a^1)(x - a^2), coefficient i of x^i, monic term dropped
  typedef symbol_t [CHECK_SYMBOLS-1:0] generator_t;

  function automatic generator_t rs_generator();
    symbol_t [CHECK_SYMBOLS:0] poly;
    symbol_t root;
    poly = '0;
    poly[0] = 8'h01;
    for (int root_index = 0; root_index < CHECK_SYMBOLS; root_index++) begin
      root = gf_alpha_power(root_index);
      for (int term = CHECK_SYMBOLS; term > 0; term--) begin
        poly[term] = poly[term-1] ^ gf_mul(poly[term], root);
      end
      poly[0] = gf_mul(poly[0], root);
    end
    return poly[CHECK_SYMBOLS-1:0];
  endfunction

  // x^degree mod g(x), coefficient i of x^i
  function automatic generator_t rs_power_remainder(input int degree);
    generator_t generator;
    generator_t remainder;
    symbol_t carry;
    generator = rs_generator();
    remainder = '0;
    remainder[0] = 8'h01;
    for (int step = 0; step < degree; step++) begin
      carry = remainder[CHECK_SYMBOLS-1];
      for (int term = CHECK_SYMBOLS - 1; term > 0; term--) begin
        remainder[term] = remainder[term-1] ^ gf_mul(carry, generator[term]);
      end
      remainder[0] = gf_mul(carry, generator[0]);
    end
    return remainder;
  endfunction

  // Slot k carries the coefficient of x^(slots-1-k). Check slot slots-3+j holds the
  // coefficient of x^(2-j), so data slot k adds coefficient 2-j of x^(slots-1-k) mod g.
  function automatic symbol_t rs_check_coefficient(input int slots, input int slot,
                                                   input int check);
    generator_t remainder;
    remainder = rs_power_remainder(slots - 1 - slot);
    return remainder[CHECK_SYMBOLS-1-check];
  endfunction

  function automatic symbol_t rs_syndrome_coefficient(input int slots, input int slot,
                                                      input int root);
    return gf_alpha_power(root * (slots - 1 - slot));
  endfunction

  // Hamming layout over the single bits
  function automatic bit is_power_of_two(input int value);
    return value > 0 && (value & (value - 1)) == 0;
  endfunction

  function automatic int ham_parity_bits(input int slots);
    int count;
    count = 0;
    while ((1 << count) <= slots - 1) count++;
    return count;
  endfunction

  function automatic int ham_data_bits(input int slots);
    return slots - 1 - ham_parity_bits(slots);
  endfunction

  // Position of each Hamming data bit, for rows of up to MAX_ROW_SLOTS slots
  localparam int MAX_ROW_SLOTS = 32;
  localparam int HAM_POSITION_W = $clog2(MAX_ROW_SLOTS);
  typedef logic [MAX_ROW_SLOTS-1:0][HAM_POSITION_W-1:0] ham_position_table_t;

  function automatic ham_position_table_t ham_position_build();
    ham_position_table_t table_value;
    int data_bit;
    data_bit = 0;
    table_value = '0;
    for (int position = 3; position < MAX_ROW_SLOTS; position++) begin
      if (!is_power_of_two(position)) begin
        table_value[data_bit] = HAM_POSITION_W'(position);
        data_bit++;
      end
    end
    return table_value;
  endfunction

  localparam ham_position_table_t HAM_DATA_POSITIONS = ham_position_build();

  function automatic int data_symbols(input int slots);
    return slots - CHECK_SYMBOLS;
  endfunction

  function automatic int data_width(input int slots);
    return SYMBOL_WIDTH * data_symbols(slots) + ham_data_bits(slots);
  endfunction

  function automatic int strobe_width(input int slots);
    return (data_width(slots) + SYMBOL_WIDTH - 1) / SYMBOL_WIDTH;
  endfunction

  localparam int CODEC_DATA_WIDTH = data_width(CODEC_ROW_SLOTS);
  localparam int CODEC_STROBE_WIDTH = strobe_width(CODEC_ROW_SLOTS);

endpackage
