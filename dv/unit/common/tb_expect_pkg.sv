package tb_expect_pkg;

  // x, z, ? and _ pass as digits in a read of %h or %d, so a file that holds one is refused
  function automatic void refuse_digits(string path);
    int fd;
    int number;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      number++;
      foreach (line[i])
      if (line[i] inside {"x", "X", "z", "Z", "?", "_"})
        $fatal(1, "%s: line %0d does not parse", path, number);
    end
    $fclose(fd);
  endfunction

endpackage
