// Unit stimulus player and result recorder

module ck_unit_port #(
    parameter int unsigned IN_W               = 64,
    parameter int unsigned OUT_W              = 64,
    parameter string       NAME               = "port",
    parameter int unsigned MAX_WORDS          = 40000,
    parameter int unsigned TAIL_CYCLES        = 0,
    parameter bit          RECORD_AFTER_DRIVE = 1'b1
) (
    input  logic             clk,
    input  logic             start,
    output logic [ IN_W-1:0] stimulus,
    input  logic [OUT_W-1:0] result,
    output logic             done
);

  logic [IN_W-1:0] words[MAX_WORDS];
  string directory;
  int unsigned count;

  initial begin
    stimulus = '0;
    done = 1'b0;
    if (!$value$plusargs("ck_dir=%s", directory)) begin
      $fatal(1, "%s: no +ck_dir given", NAME);
    end
  end

  // Load the words, play one per cycle and record the result every cycle
  always @(posedge start) begin
    int in_file;
    int out_file;
    logic [IN_W-1:0] word;

    done = 1'b0;
    in_file = $fopen({directory, "/", NAME, ".in"}, "r");
    if (in_file == 0) begin
      $fatal(1, "%s: cannot open %s.in", NAME, NAME);
    end
    count = 0;
    while ($fscanf(
        in_file, "%h\n", word
    ) == 1) begin
      if (count >= MAX_WORDS) begin
        $fatal(1, "%s: more than %0d words", NAME, MAX_WORDS);
      end
      words[count] = word;
      count++;
    end
    $fclose(in_file);
    $display("%s: playing %0d words", NAME, count);

    // With RECORD_AFTER_DRIVE the result on line i is the one seen in the cycle that word i is presented,
    // otherwise it is the result of the cycle before.
    out_file = $fopen({directory, "/", NAME, ".out"}, "w");
    for (int unsigned i = 0; i < count + TAIL_CYCLES; i++) begin
      @(negedge clk);
      if (!RECORD_AFTER_DRIVE) begin
        $fwrite(out_file, "%h\n", result);
      end
      stimulus = i < count ? words[i] : '0;
      if (RECORD_AFTER_DRIVE) begin
        #0.5;
        $fwrite(out_file, "%h\n", result);
      end
    end
    $fclose(out_file);
    done = 1'b1;
  end

endmodule
