class ppl_tb_report;
  static int errors = 0;
  static int checks = 0;
  static longint cycle = 0;
  static int max_printed = 50;

  static function void error(string text);
    errors++;
    if (errors <= max_printed) begin
      $display("[%0d] ERROR %s", cycle, text);
    end else if (errors == max_printed + 1) begin
      $display("[%0d] ERROR further errors not printed", cycle);
    end
  endfunction

  static int model_errors = 0;

  static function void model_error(string text);
    model_errors++;
    error(text);
  endfunction

  static function void check(bit condition, string text);
    checks++;
    if (!condition) begin
      error(text);
    end
  endfunction

  static function void info(string text);
    $display("[%0d] %s", cycle, text);
  endfunction
endclass
