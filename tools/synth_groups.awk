# Failing endpoints grouped by unit and by start and end register

# Name a register bit or port by its group: hierarchy and name without indexes
function group_of(pin, name) {
  name = pin
  sub(/\/[A-Za-z0-9_]+$/, "", name)
  sub(/\$_.*$/, "", name)
  gsub(/\[[0-9]+\]/, "", name)
  return name
}

function unit_of(name) {
  if (name ~ /^u_[a-z0-9_]+\./) {
    sub(/\..*$/, "", name)
    return name
  }
  return "top"
}

/^Endpoint / {
  end_pin = $2
  sub(/,$/, "", end_pin)
  slack = $4
  slack = slack + 0
  start_pin = (NF >= 6) ? $6 : "(unnamed)"
  end_group = group_of(end_pin)
  start_group = group_of(start_pin)
  unit = unit_of(end_group)
  key = unit " " start_group " -> " end_group
  total++
  tns += slack
  unit_count[unit]++
  unit_tns[unit] += slack
  if (!(unit in unit_worst) || slack < unit_worst[unit]) {
    unit_worst[unit] = slack
  }
  group_count[key]++
  if (!(key in group_worst) || slack < group_worst[key]) {
    group_worst[key] = slack
  }
}

END {
  printf "endpoints %d total_slack_ps %.1f\n", total, tns
  print "by unit of the endpoint: worst_ps endpoints total_ps unit"
  for (unit in unit_count) {
    printf "  %9.1f %7d %11.1f %s\n", unit_worst[unit], unit_count[unit], unit_tns[unit], unit \
      | "sort -n -k1"
  }
  close("sort -n -k1")
  print "by start and end register: worst_ps endpoints unit start -> end"
  for (key in group_count) {
    printf "  %9.1f %7d %s\n", group_worst[key], group_count[key], key | "sort -n -k1"
  }
  close("sort -n -k1")
}
