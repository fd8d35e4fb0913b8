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
  probes[count++] = sprintf("    if ($isunknown(u_dut.%s.QN)) begin\n      x_flops++;\n      $fdisplay(flop_file, \"%%s\", \"%s\");\n    end", path, name)
}

END {
  if (failed) exit 1
  if (count == 0) {
    print "no flop found" > "/dev/stderr"
    exit 1
  }
  printf "  localparam int unsigned NumFlops = %d;\n\n", count
  print "  task automatic count_x_flops();"
  for (i = 0; i < count; i++) print probes[i]
  print "  endtask"
}
