# Probes of every flop of a flat netlist, for tb_reset_x

$1 ~ /^(DFF|ASYNC_DFF|SDF|DHL|DLL)/ && $NF == "(" {
  if ($1 !~ /^(DFF|DFFASR)HQN/) {
    print "flop cell " $1 " has no QN probe" > "/dev/stderr"
    failed = 1
    exit 1
  }
  name = $2
  sub(/^\\/, "", name)
  gsub(/"/, "\\\"", name)
  path = ($2 ~ /^\\/) ? $2 " " : $2

  # Only the flops with an asynchronous set or reset are mapped to DFFASR
  reset = $1 ~ /^DFFASR/
  reset_flops += reset
  probe = sprintf("    if ($isunknown(u_dut.%s.QN)) begin\n      x_flops++;\n", path)
  if (reset) probe = probe "      x_reset_flops++;\n"
  probes[count++] = probe sprintf("      $fdisplay(flop_file, \"%%s\", \"%s%s\");\n    end", name,
    reset ? " reset" : "")
}

END {
  if (failed) exit 1
  if (count == 0) {
    print "no flop found" > "/dev/stderr"
    exit 1
  }
  printf "  localparam int unsigned NumFlops = %d;\n", count
  printf "  localparam int unsigned NumResetFlops = %d;\n\n", reset_flops
  print "  task automatic count_x_flops();"
  for (i = 0; i < count; i++) print probes[i]
  print "  endtask"
}
