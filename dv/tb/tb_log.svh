// Check failures and the test outcome
class tb_log;
  static int unsigned errors;
  static string test_name = "unnamed";
  static string first_error;

  static function void error(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 20) $display("CHECK FAILED: %s", message);
  endfunction

  static function void check(bit condition, string message);
    if (!condition) error(message);
  endfunction
endclass
