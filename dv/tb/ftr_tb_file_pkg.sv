// =============================================================================
// ftr_tb_file_pkg.sv
// Case file line reader
// =============================================================================

package ftr_tb_file_pkg;
  import ftr_tb_pkg::skip_line;

  // Data lines of a text file in file order, comments and blank lines left out.
  // Returns 0 when the file cannot be opened, and the caller decides whether
  // that is an error.
  function automatic bit read_lines(input string path, output string lines[$]);
    int    file;
    string line;

    lines.delete();
    file = $fopen(path, "r");
    if (file == 0) return 1'b0;
    while ($fgets(line, file) != 0) if (!skip_line(line)) lines.push_back(line);
    $fclose(file);
    return 1'b1;
  endfunction

endpackage
