// Round trip of the SECDED pair with no, one and two flipped bits.
module tb_secded;

  logic [63:0] data;
  logic [7:0]  check;
  logic [71:0] codeword;
  logic [71:0] flips;
  logic [63:0] decoded;
  logic        single;
  logic        double;
  int unsigned errors;
  int unsigned seed;

  mkc_secded_enc u_enc (
    .data_i  (data),
    .check_o (check)
  );

  mkc_secded_dec u_dec (
    .data_i   (codeword[63:0]),
    .check_i  (codeword[71:64]),
    .data_o   (decoded),
    .single_o (single),
    .double_o (double)
  );

  // REFERENCE
  // Independent of the encoder: any single flip must be corrected and any double flagged.
  task automatic check_case(int unsigned flipped);
    #1;
    case (flipped)
      0:
      if (decoded !== data || single || double) begin
        $display("ERROR clean word %h: decoded %h single %b double %b", data, decoded, single,
                 double);
        errors++;
      end
      1:
      if (decoded !== data || !single || double) begin
        $display("ERROR one flip %h of %h: decoded %h single %b double %b", flips, data, decoded,
                 single, double);
        errors++;
      end
      default:
      if (!double || single) begin
        $display("ERROR two flips %h of %h: single %b double %b", flips, data, single, double);
        errors++;
      end
    endcase
  endtask

  initial begin
    int unsigned first;
    int unsigned second;
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // EXHAUSTIVE POSITIONS
    for (int unsigned trial = 0; trial < 20; trial++) begin
      data = {$urandom, $urandom};
      #1;
      for (int unsigned i = 0; i < 72; i++) begin
        flips = 72'(1) << i;
        codeword = {check, data} ^ flips;
        check_case(1);
        for (int unsigned j = i + 1; j < 72; j += 7) begin
          flips = (72'(1) << i) | (72'(1) << j);
          codeword = {check, data} ^ flips;
          check_case(2);
        end
      end
    end

    // RANDOM WORDS
    for (int unsigned trial = 0; trial < 20000; trial++) begin
      data = {$urandom, $urandom};
      if (trial < 4) data = (trial[0]) ? '1 : '0;
      #1;
      case ($urandom_range(
          2
      ))
        0: begin
          flips = '0;
          codeword = {check, data};
          check_case(0);
        end
        1: begin
          first = $urandom_range(71);
          flips = 72'(1) << first;
          codeword = {check, data} ^ flips;
          check_case(1);
        end
        default: begin
          first  = $urandom_range(71);
          second = (first + 1 + $urandom_range(70)) % 72;
          flips = (72'(1) << first) | (72'(1) << second);
          codeword = {check, data} ^ flips;
          check_case(2);
        end
      endcase
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
