package nc_metric_pkg;

  import nc_pkg::*;
  import nc_ring_pkg::*;

  // stage that registers each result, counted from the unit input
  localparam int STAGE_RING = 1;
  localparam int STAGE_CAND = 2;
  localparam int STAGE_PRODUCT = 3;
  localparam int STAGE_RAD = 4;
  localparam int STAGE_SEGMENT = 4;
  localparam int STAGE_PWL_MUL = 5;
  localparam int STAGE_WEIGHT = 6;
  localparam int STAGE_ROOT_INDEX = 7;
  localparam int STAGE_FOLD = 7;
  localparam int STAGE_ROOT = 8;
  localparam int STAGE_DTHETA = 8;
  localparam int STAGE_ANGLE = 9;
  localparam int STAGE_SUM = 10;
  localparam int STAGE_MIN = 11;
  localparam int STAGE_OUT = 12;

  // root table and angular term word lengths
  localparam int ROOT_IDX_W = 6;
  localparam int ROOT_FRAC = 3;
  localparam int A_FRAC = 0;
  localparam int DT_DROP = 1;

  // lanes that share one copy of the settings
  localparam int GROUP_LANES_MAX = 16;
  localparam int GROUP_LANES = (LANES < GROUP_LANES_MAX) ? LANES : GROUP_LANES_MAX;
  localparam int GROUPS = LANES / GROUP_LANES;

  // radial term
  localparam int SHIFT_W = 3;
  localparam int SHIFT_MAX = (1 << SHIFT_W) - 1;
  localparam int RAD_SQ_W = 2 * MAG_W;
  localparam int RAD_W = METRIC_W;
  localparam int METRIC_MAX = (1 << METRIC_W) - 1;
  localparam int RAD_MAX = METRIC_MAX;

  // weight, p*slope + offset with offset = icpt*2^SLOPE_FRAC - slope*bp
  localparam int SEG_W = $clog2(PWL_SEGS);
  localparam int PWL_PARTS = 4;
  localparam int PWL_PART_BITS = (PROD_W + PWL_PARTS - 1) / PWL_PARTS;
  localparam int PWL_PART_W = SLOPE_W + PWL_PART_BITS;
  localparam int BP_PRODUCT_W = SLOPE_W + PROD_W;
  localparam int OFFSET_W = SLOPE_W + PROD_W + 1;
  localparam int PWL_ACC_W = SLOPE_W + PROD_W + 2;
  localparam int PWL_RAW_W = PWL_ACC_W - SLOPE_FRAC;
  localparam int WEIGHT_MAX = (1 << WEIGHT_W) - 1;

  typedef logic [PWL_PARTS-1:0][PWL_PART_W-1:0] nc_pwl_parts_t;

  // slope times a product, as one signed product for each PWL_PART_BITS of the product
  function automatic nc_pwl_parts_t pwl_parts(input logic [SLOPE_W-1:0] slope,
                                              input logic [PROD_W-1:0] product);
    logic [PWL_PARTS*PWL_PART_BITS-1:0] padded = '0;
    nc_pwl_parts_t parts;
    padded[PROD_W-1:0] = product;
    for (int j = 0; j < PWL_PARTS; j++) begin
      parts[j] = PWL_PART_W'($signed(slope)) *
          $signed({1'b0, padded[j*PWL_PART_BITS+:PWL_PART_BITS]});
    end
    return parts;
  endfunction

  function automatic logic [PWL_ACC_W-1:0] pwl_parts_sum(input nc_pwl_parts_t parts);
    logic [PWL_ACC_W-1:0] sum = '0;
    for (int j = 0; j < PWL_PARTS; j++) begin
      sum = sum + (PWL_ACC_W'($signed(parts[j])) << (j * PWL_PART_BITS));
    end
    return sum;
  endfunction

  // euclidean weight as one pwl segment: (632*p + 2^15) >> 16 == (10112*p + 2^19) >> 20
  localparam int EUCLID_SLOPE = EUCLID_GAIN << (SLOPE_FRAC - EUCLID_SHIFT);
  localparam logic [OFFSET_W-1:0] EUCLID_OFFSET = OFFSET_W'(1) << (SLOPE_FRAC - 1);

  // root table, ROOT[i] = floor(2^ROOT_FRAC*sqrt(i) + 1/2) = (isqrt(i*2^(2*ROOT_FRAC + 2)) + 1) >> 1
  localparam int ROOT_ENTRIES = 1 << ROOT_IDX_W;
  localparam int ROOT_SQUARE_W = ROOT_IDX_W + 2 * ROOT_FRAC + 2;

  function automatic int root_entry(int index);
    longint square = longint'(index) << (2 * ROOT_FRAC + 2);
    longint root = 0;
    longint trial;
    for (int bit_index = ROOT_SQUARE_W / 2 + 1; bit_index >= 0; bit_index--) begin
      trial = root + (longint'(1) << bit_index);
      if (trial * trial <= square) begin
        root = trial;
      end
    end
    return int'((root + 1) >> 1);
  endfunction

  localparam int ROOT_MAX = root_entry(ROOT_ENTRIES - 1);
  localparam int ROOT_W = $clog2(ROOT_MAX + 1);

  typedef logic [ROOT_ENTRIES-1:0][ROOT_W-1:0] nc_root_table_t;

  function automatic nc_root_table_t root_table();
    nc_root_table_t table_value;
    for (int index = 0; index < ROOT_ENTRIES; index++) begin
      table_value[index] = ROOT_W'(root_entry(index));
    end
    return table_value;
  endfunction

  localparam nc_root_table_t ROOT = root_table();

  // root argument v = w << (shift mod 2), exponent e and table index v >> 2e
  localparam int ROOT_ARG_W = WEIGHT_W + 1;
  localparam int ROOT_EXP_MAX = (ROOT_ARG_W > ROOT_IDX_W) ? (ROOT_ARG_W - ROOT_IDX_W + 1) / 2 : 0;
  localparam int ROOT_EXP_W = $clog2(ROOT_EXP_MAX + 1);
  localparam int ROOT_NORMAL_MIN = ROOT_ENTRIES / 4;

  function automatic int root_exponent(longint arg);
    int exponent = 0;
    for (int e = 1; e <= ROOT_EXP_MAX; e++) begin
      if ((arg >> (ROOT_IDX_W + 2 * e - 2)) != 0) begin
        exponent = e;
      end
    end
    return exponent;
  endfunction

  // shift sa = SA_BASE + ((shift + 1) >> 1) - e
  localparam int SA_BASE = ROOT_FRAC + WEIGHT_FRAC / 2 - A_FRAC - DT_DROP;
  localparam int SA_MAX = SA_BASE + (SHIFT_MAX + 1) / 2;
  localparam int SA_W = $clog2(SA_MAX + 1);

  function automatic int sa_least();
    int least = SA_MAX;
    for (int shift = 0; shift <= SHIFT_MAX; shift++) begin
      int sa = SA_BASE + (shift + 1) / 2 - root_exponent(longint'(WEIGHT_MAX) << (shift % 2));
      if (sa < least) begin
        least = sa;
      end
    end
    return least;
  endfunction

  localparam int SA_MIN = sa_least();

  // angular term a = min((root*(dtheta >> DT_DROP)) >> sa, A_MAX)
  localparam int DTHETA_MAX = (1 << QUAD_ANGLE_W) / 2;
  localparam int DTHETA_USED_MAX = DTHETA_MAX >> DT_DROP;
  localparam int DTHETA_USED_W = $clog2(DTHETA_USED_MAX + 1);
  localparam int ANGLE_PRODUCT_W = $clog2(ROOT_MAX * DTHETA_USED_MAX + 1);
  localparam int A_MAX = 1 << ((METRIC_W + 1) / 2 + A_FRAC);
  localparam int A_W = $clog2(A_MAX + 1);
  localparam int A_SQ_W = 2 * A_W;
  localparam int ANGLE_TERM_MAX = (A_MAX * A_MAX) >> (2 * A_FRAC);
  localparam int CAND_SUM_W = $clog2(RAD_MAX + ANGLE_TERM_MAX + 1);

  // min tree, two levels in the first stage and the rest in the second
  localparam int MIN_GROUPS = (CANDS + 3) / 4;

  // population count as a balanced adder tree, for the ring and segment counts
  localparam int COUNT_IN = 32;
  localparam int COUNT_W = $clog2(COUNT_IN) + 1;

  function automatic logic [COUNT_W-1:0] count_ones(input logic [COUNT_IN-1:0] bits);
    logic [COUNT_W-1:0] level[COUNT_IN];
    for (int i = 0; i < COUNT_IN; i++) begin
      level[i] = COUNT_W'(bits[i]);
    end
    for (int width = COUNT_IN / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  // settings of one bank, by the stage that reads them
  typedef struct packed {
    logic [NUM_THR-1:0][MAG_W-1:0] thr;
    logic [NUM_THR-1:0] thr_used;
  } nc_ring_set_t;

  typedef struct packed {
    nc_format_e fmt;
    logic [RING_W-1:0] ring_last;
    logic [NUM_RINGS-1:0][MAG_W-1:0] radius;
  } nc_cand_set_t;

  typedef struct packed {
    logic [SHIFT_W-1:0] shift;
    logic [PWL_SEGS-1:1][PROD_W-1:0] bp;
    logic [PWL_SEGS-1:0][SLOPE_W-1:0] slope;
    logic [PWL_SEGS-1:0][OFFSET_W-1:0] offset;
  } nc_weight_set_t;

  // folded point angles of a candidate ring
  typedef struct packed {
    logic [FOLD_W-1:0] bound;
    logic [FOLD_POINTS-1:0][FOLD_W-1:0] point;
  } nc_fold_points_t;

endpackage
