// ============================================================================
// tb_secded_check.sv : exhaustive SECDED check for one width
// ============================================================================

// Every single and double error position, each on fresh random data, against
// the testbench's own encoder built from the code's definition.
module tb_secded_check #(
    parameter int unsigned DATA_W  = 64,
    parameter int unsigned CHECK_W = 8
) (
    input  bit start_i,
    output bit done_o,
    output int passed_o,
    output int failed_o
);

  localparam int unsigned CODE_W = DATA_W + CHECK_W;
  localparam int unsigned NUM_CLEAN = 2000;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [CHECK_W-1:0] check_t;
  typedef logic [CODE_W-1:0] code_t;

  // ==========================================================================
  // Devices
  // ==========================================================================

  data_t enc_data;
  logic  enc_poison;
  code_t enc_code;
  code_t dec_code;
  data_t dec_data;
  logic  dec_ce;
  logic  dec_ue;

  tsp_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i  (enc_data),
      .poison_i(enc_poison),
      .code_o  (enc_code)
  );

  tsp_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i(dec_code),
      .data_o(dec_data),
      .ce_o  (dec_ce),
      .ue_o  (dec_ue)
  );

  // ==========================================================================
  // Reference code
  // ==========================================================================

  // Hsiao: data column i is the i-th odd-weight value of weight >= 3, taken
  // by increasing weight and then increasing value; check bit j has column 1 << j.
  check_t ref_column[DATA_W];

  function automatic void build_reference();
    int unsigned next = 0;
    for (int unsigned weight = 3; weight <= CHECK_W && next < DATA_W; weight += 2) begin
      for (int unsigned value = 1; value < (1 << CHECK_W) && next < DATA_W; value++) begin
        if ($countones(value) == weight) begin
          ref_column[next] = check_t'(value);
          next++;
        end
      end
    end
  endfunction

  function automatic code_t ref_encode(data_t data, bit poison);
    check_t check = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if (data[i]) check ^= ref_column[i];
    end
    if (poison) check ^= check_t'(3);
    return {check, data};
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int unsigned i = 0; i < DATA_W; i++) data[i] = 1'($urandom);
    return data;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check(input bit ok, input string what);
    if (ok) passed_o++;
    else begin
      failed_o++;
      if (failed_o < 10) $display("FAIL DATA_W=%0d: %s", DATA_W, what);
    end
  endtask

  task automatic check_decode(input code_t code, input data_t expect_data, input bit expect_ce,
                              input bit expect_ue, input string what);
    dec_code = code;
    #1;
    check(dec_data === expect_data && dec_ce === expect_ce && dec_ue === expect_ue, $sformatf(
          "%s: code %h gave data %h ce %b ue %b, expected %h %b %b",
          what,
          code,
          dec_data,
          dec_ce,
          dec_ue,
          expect_data,
          expect_ce,
          expect_ue
          ));
  endtask

  initial begin
    data_t data;
    code_t code;

    passed_o = 0;
    failed_o = 0;
    done_o = 1'b0;
    enc_data = '0;
    enc_poison = 1'b0;
    dec_code = '0;
    wait (start_i);
    build_reference();

    // the reference is a SECDED code: distinct odd columns of weight 3 or more
    check(tsp_pkg::secded_check_bits(DATA_W) == CHECK_W, "check width");
    for (int unsigned i = 0; i < DATA_W; i++) begin
      check($countones(ref_column[i]) >= 3 && $countones(ref_column[i]) % 2 == 1, "column weight");
      for (int unsigned k = 0; k < i; k++) begin
        check(ref_column[i] != ref_column[k], "distinct columns");
      end
    end

    // encoder, clean and poisoned
    for (int unsigned n = 0; n < NUM_CLEAN; n++) begin
      data = (n == 0) ? '0 : (n == 1) ? '1 : random_data();
      enc_data = data;
      enc_poison = 1'b0;
      #1 check(enc_code === ref_encode(data, 1'b0), $sformatf("encode %h", data));
      enc_poison = 1'b1;
      #1 check(enc_code === ref_encode(data, 1'b1), $sformatf("encode poisoned %h", data));
      check_decode(ref_encode(data, 1'b0), data, 1'b0, 1'b0, "clean");
      check_decode(ref_encode(data, 1'b1), data, 1'b0, 1'b1, "poisoned");
    end

    // every single error
    for (int unsigned p = 0; p < CODE_W; p++) begin
      repeat (4) begin
        data = random_data();
        code = ref_encode(data, 1'b0);
        code[p] = ~code[p];
        check_decode(code, data, 1'b1, 1'b0, $sformatf("single error at %0d", p));
      end
    end

    // every double error; the data comes back uncorrected
    for (int unsigned p = 0; p < CODE_W; p++) begin
      for (int unsigned q = p + 1; q < CODE_W; q++) begin
        data = random_data();
        code = ref_encode(data, 1'b0);
        code[p] = ~code[p];
        code[q] = ~code[q];
        check_decode(code, code[DATA_W-1:0], 1'b0, 1'b1, $sformatf("double error at %0d %0d", p, q
                     ));
      end
    end

    done_o = 1'b1;
  end

endmodule
