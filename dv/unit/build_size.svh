// Build size of the unit vectors

`ifdef BTH_REDUCED
  localparam string BUILD_SIZE = "reduced";
`else
  localparam string BUILD_SIZE = "full";
`endif

  // Open one vector file and refuse one written for the other build size
  function automatic int open_vectors(string folder, string name);
    int fd;
    string token;
    string size;
    int chk_max;
    int stream_slots;
    fd = $fopen({folder, "/", name, ".vec"}, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL: cannot open %s/%s.vec", folder, name);
    end
    if ($fscanf(fd, "%s %s %d %d", token, size, chk_max, stream_slots) != 4 || token != "size") begin
      $fatal(1, "FAIL: %s/%s.vec has no size line", folder, name);
    end
    if (size != BUILD_SIZE || chk_max != int'(CHK_MAX) || stream_slots != int'(STREAM_SLOTS)) begin
      $fatal(1, "FAIL: %s.vec is for the %s size with %0d check symbols and %0d stream slots, not %s with %0d and %0d",
             name, size, chk_max, stream_slots, BUILD_SIZE, CHK_MAX, STREAM_SLOTS);
    end
    return fd;
  endfunction
