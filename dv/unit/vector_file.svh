// Unit vector file readers

  function automatic int open_vector_file(string folder, string name);
    int fd;
    fd = $fopen({folder, "/", name, ".vec"}, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL: cannot open %s/%s.vec", folder, name);
    end
    return fd;
  endfunction

  function automatic void expect_token(int fd, string want);
    string token;
    if ($fscanf(fd, "%s", token) != 1 || token != want) begin
      $fatal(1, "FAIL: expected '%s' in the vectors, found '%s'", want, token);
    end
  endfunction

  // Append hex bytes to the list
  function automatic void read_bytes(int fd, ref byte unsigned values[$], input int count,
                                     input string what);
    logic [7:0] value;
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", value) != 1) begin
        $fatal(1, "FAIL: short %s list", what);
      end
      values.push_back(byte'(value));
    end
  endfunction
