// Unit test of mlg_secded_enc and mlg_secded_dec at the widths of the memory
// words, the conv2 weight rows and the packet ring, against columns that the
// testbench builds from the code's rule
`default_nettype none

module tb;

  localparam TIME_LIMIT = 10_000_000;

  logic memory_done;
  logic weight_done;
  logic ring_done;
  int   memory_errors;
  int   weight_errors;
  int   ring_errors;
  int   spot_errors = 0;

  secded_env #(
      .DATA_W (64),
      .CHECK_W(8),
      .SEED   (1),
      .NAME   ("memory word")
  ) u_memory (
      .done  (memory_done),
      .errors(memory_errors)
  );

  secded_env #(
      .DATA_W (152),
      .CHECK_W(9),
      .SEED   (2),
      .NAME   ("weight row")
  ) u_weight (
      .done  (weight_done),
      .errors(weight_errors)
  );

  secded_env #(
      .DATA_W (32),
      .CHECK_W(7),
      .SEED   (3),
      .NAME   ("packet ring")
  ) u_ring (
      .done  (ring_done),
      .errors(ring_errors)
  );

  task automatic spot(input string name, input int index, input int column, input int expected);
    if (column != expected) begin
      spot_errors++;
      $display("tb_secded: %s column %0d is %h, the specification gives %h", name, index, column,
               expected);
    end
  endtask

  initial begin
    fork
      begin
        wait (memory_done && weight_done && ring_done);
      end
      begin
        #(TIME_LIMIT);
        $display("FAIL tb_secded: time limit of %0d", TIME_LIMIT);
        $fatal(1);
      end
    join_any

    // Columns named in the specification
    spot("memory word", 0, u_memory.column[0], 'h07);
    spot("memory word", 1, u_memory.column[1], 'h0B);
    spot("memory word", 4, u_memory.column[4], 'h13);
    spot("memory word", 56, u_memory.column[56], 'h1F);
    spot("memory word", 63, u_memory.column[63], 'h57);
    spot("memory word", 71, u_memory.column[71], 'h80);
    spot("weight row", 0, u_weight.column[0], 'h007);
    spot("weight row", 83, u_weight.column[83], 'h1C0);
    spot("weight row", 84, u_weight.column[84], 'h01F);
    spot("weight row", 86, u_weight.column[86], 'h037);
    spot("weight row", 151, u_weight.column[151], 'h136);
    spot("weight row", 160, u_weight.column[160], 'h100);
    spot("packet ring", 0, u_ring.column[0], 'h07);
    spot("packet ring", 31, u_ring.column[31], 'h62);
    spot("packet ring", 38, u_ring.column[38], 'h40);

    if (memory_errors + weight_errors + ring_errors + spot_errors != 0) begin
      $display("FAIL tb_secded: %0d errors",
               memory_errors + weight_errors + ring_errors + spot_errors);
      $fatal(1);
    end
    $display("PASS tb_secded");
    $finish;
  end

endmodule

// Encoder, re-encoder and decoder of one width, wired as a reader uses them
module secded_env #(
    parameter int DATA_W = 64,
    parameter int CHECK_W = 8,
    parameter int SEED = 1,
    parameter string NAME = "memory word"
) (
    output logic done,
    output int   errors
);

  localparam int CODE_W = DATA_W + CHECK_W;
  localparam int RANDOM_WORDS = 64;
  localparam int SINGLE_WORDS = 16;
  localparam int DOUBLE_WORDS = 3;

  // Stimulus
  logic [ DATA_W-1:0] data;
  logic [ CODE_W-1:0] flip;

  // DUT outputs
  logic [CHECK_W-1:0] check;
  logic [ DATA_W-1:0] received_data;
  logic [CHECK_W-1:0] received_check;
  logic [CHECK_W-1:0] recheck;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] fixed_data;
  logic               corrected;
  logic               uncorrectable;

  // Code word columns, data bits first
  logic [CHECK_W-1:0] column         [CODE_W];

  mlg_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_encode (
      .enc_data (data),
      .enc_check(check)
  );

  assign received_data  = data ^ flip[DATA_W-1:0];
  assign received_check = check ^ flip[CODE_W-1:DATA_W];

  mlg_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_recheck (
      .enc_data (received_data),
      .enc_check(recheck)
  );

  assign syndrome = received_check ^ recheck;

  mlg_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_decode (
      .dec_data         (received_data),
      .dec_syndrome     (syndrome),
      .dec_fixed_data   (fixed_data),
      .dec_corrected    (corrected),
      .dec_uncorrectable(uncorrectable)
  );

  task automatic fail(input string reason);
    errors++;
    if (errors <= 10) $display("tb_secded: %s: %s", NAME, reason);
  endtask

  // Reference code

  function automatic logic [CHECK_W-1:0] check_of(input logic [CODE_W-1:0] word);
    logic [CHECK_W-1:0] sum = '0;
    for (int k = 0; k < CODE_W; k++) begin
      if (word[k]) sum ^= column[k];
    end
    return sum;
  endfunction

  // Data bit i takes the i-th value of weight 3, then of weight 5, and
  // check bit j takes 1 << j.
  task automatic build_columns();
    int found = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < (1 << CHECK_W); value++) begin
        if ($countones(value) == weight && found < DATA_W) begin
          column[found] = CHECK_W'(value);
          found++;
        end
      end
    end
    if (found != DATA_W) fail($sformatf("the rule gives only %0d data columns", found));
    for (int j = 0; j < CHECK_W; j++) column[DATA_W+j] = CHECK_W'(1 << j);

    // Odd weight and distinct columns make the code SECDED
    for (int k = 0; k < CODE_W; k++) begin
      if ($countones(column[k]) % 2 != 1) fail($sformatf("column %0d has even weight", k));
      for (int m = 0; m < k; m++) begin
        if (column[k] == column[m]) fail($sformatf("columns %0d and %0d are equal", m, k));
      end
    end
  endtask

  // Apply one word with up to two flipped code bits and compare
  task automatic apply(input logic [DATA_W-1:0] value, input int first, input int second);
    logic [CODE_W-1:0] mask = '0;
    logic [CHECK_W-1:0] expected_syndrome;
    int flips;
    if (first >= 0) mask[first] = 1'b1;
    if (second >= 0) mask[second] = 1'b1;
    flips = $countones(mask);
    expected_syndrome = check_of(mask);

    data = value;
    flip = mask;
    #1;

    if (check !== check_of({{CHECK_W{1'b0}}, value})) begin
      fail($sformatf(
           "check bits %h of %h, expected %h", check, value, check_of({{CHECK_W{1'b0}}, value})));
    end
    if (syndrome !== expected_syndrome) begin
      fail($sformatf(
           "syndrome %h with bits %0d and %0d flipped, expected %h",
           syndrome,
           first,
           second,
           expected_syndrome
           ));
    end
    case (flips)
      0: begin
        if (fixed_data !== value || corrected !== 1'b0 || uncorrectable !== 1'b0) begin
          fail($sformatf(
               "clean word %h decoded as %h, corrected %b, uncorrectable %b",
               value,
               fixed_data,
               corrected,
               uncorrectable
               ));
        end
      end
      1: begin
        if (fixed_data !== value || corrected !== 1'b1 || uncorrectable !== 1'b0) begin
          fail($sformatf(
               "bit %0d flipped in %h decoded as %h, corrected %b, uncorrectable %b",
               first,
               value,
               fixed_data,
               corrected,
               uncorrectable
               ));
        end
      end
      default: begin
        if (fixed_data !== received_data || corrected !== 1'b0 || uncorrectable !== 1'b1) begin
          fail($sformatf(
               "bits %0d and %0d flipped in %h decoded as %h, corrected %b, uncorrectable %b",
               first,
               second,
               value,
               fixed_data,
               corrected,
               uncorrectable
               ));
        end
      end
    endcase
  endtask

  function automatic logic [DATA_W-1:0] random_word();
    logic [DATA_W-1:0] word;
    for (int k = 0; k < DATA_W; k += 32) word[k+:32] = $urandom;
    return word;
  endfunction

  initial begin
    logic [DATA_W-1:0] words[$];
    automatic int singles = 0;
    automatic int doubles = 0;
    done   = 1'b0;
    errors = 0;
    data   = '0;
    flip   = '0;
    void'($urandom(SEED));
    build_columns();

    // Zero, all ones and random words
    words.push_back('0);
    words.push_back('1);
    repeat (RANDOM_WORDS) words.push_back(random_word());

    // Round trip and the columns one data bit at a time
    foreach (words[w]) apply(words[w], -1, -1);
    for (int i = 0; i < DATA_W; i++) begin
      apply(DATA_W'(1) << i, -1, -1);
      if (check !== column[i])
        fail($sformatf("data bit %0d has column %h, expected %h", i, check, column[i]));
    end

    // Every single-bit error
    for (int w = 0; w < SINGLE_WORDS; w++) begin
      for (int k = 0; k < CODE_W; k++) begin
        apply(words[w], k, -1);
        singles++;
      end
    end

    // Every double-bit error
    for (int w = 0; w < DOUBLE_WORDS; w++) begin
      for (int k = 1; k < CODE_W; k++) begin
        for (int m = 0; m < k; m++) begin
          apply(words[w], m, k);
          doubles++;
        end
      end
    end

    $display(
        "tb_secded: %s, %0d data and %0d check bits: %0d words, %0d single and %0d double errors, %0d errors",
        NAME, DATA_W, CHECK_W, words.size(), singles, doubles, errors);
    done = 1'b1;
  end

endmodule
