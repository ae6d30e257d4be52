// Top testbench helpers

package sol_tb_pkg;

  // Open a file of the +expected folder for reading, and stop the run if it cannot be read
  function automatic int open_expected(input string who, input string name, output string path);
    string dir;
    int fd;
    if (!$value$plusargs("expected=%s", dir)) begin
      $fatal(1, "%s: no +expected folder given", who);
    end
    path = {dir, "/", name};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "%s: cannot open %s", who, path);
    end
    return fd;
  endfunction

endpackage
