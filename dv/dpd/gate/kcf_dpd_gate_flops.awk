# =============================================================================
# kcf_dpd_gate_flops.awk
# Reset flop checks of kcf_dpd_gate_x_tb taken from a netlist
# =============================================================================

function pin_net(line, pin,    net) {
  net = line
  sub(".*\\." pin "\\(", "", net)
  sub("\\)[ ,]*$", "", net)
  gsub(/ /, "", net)
  return net
}

function tied_high(net) {
  return net == "1'h1" || net == "1'b1" || (net in high)
}

# -----------------------------------------------------------------------------
# Tie cells and flops
# -----------------------------------------------------------------------------

/^  TIEHIx[0-9]+_ASAP7_75t_R / { tie = 1; next }
tie && /\.H\(/                  { high[pin_net($0, "H")] = 1; tie = 0; next }

/^  DFFASRHQNx[0-9]+_ASAP7_75t_R / {
  flop = 1
  count++
  name[count] = $2
}
flop && /\.RESETN\(/ { reset[count] = pin_net($0, "RESETN") }
flop && /\.SETN\(/   { set[count] = pin_net($0, "SETN") }
flop && /^  \);/     { flop = 0 }

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

# An escaped name needs a blank before the dot that follows it
END {
  checked = 0
  for (n = 1; n <= count; n++) {
    label = name[n]
    sub(/^\\/, "", label)
    path = "dut." name[n] " .QN"
    if (!tied_high(reset[n]) && tied_high(set[n])) {
      printf "      check_flop(%s, 1'b1, \"%s\");\n", path, label
    } else if (tied_high(reset[n]) && !tied_high(set[n])) {
      printf "      check_flop(%s, 1'b0, \"%s\");\n", path, label
    } else if (!tied_high(reset[n]) && !tied_high(set[n])) {
      printf "      check_flop_known(%s, \"%s\");\n", path, label
    } else {
      continue
    }
    checked++
  }
  if (checked == 0) {
    print "no flop with a reset or set in the netlist" > "/dev/stderr"
    exit 1
  }
}
