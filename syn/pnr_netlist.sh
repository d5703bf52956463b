#!/usr/bin/env bash
# Cut one unit and the modules below it out of the hierarchical top netlist
set -euo pipefail

netlist="$1"
unit="$2"
instance="$3"

awk -v unit="$unit" -v path="\\\\$unit\$hgm_top.$instance" '
  function module_name(line, fields) {
    split(line, fields, /[ (;]+/)
    return fields[2]
  }

  # Record each module and the masters it instantiates
  FNR == NR {
    if ($1 == "module") {
      current = module_name($0)
      defined[current] = 1
      if (current == path || current == unit) top = current
    } else if (current != "" && $0 ~ /^  [^ ]+ +[^ ]+ +\($/) {
      uses[current] = uses[current] " " $1
    } else if ($1 == "endmodule") {
      current = ""
    }
    next
  }

  # Keep the unit and every module below it, and give the unit its plain name
  FNR == 1 {
    if (top == "") {
      print "pnr_netlist: no module for " unit > "/dev/stderr"
      exit 1
    }
    keep[top] = 1
    queue[1] = top
    tail = 1
    for (head = 1; head <= tail; head++) {
      count = split(uses[queue[head]], masters, " ")
      for (i = 1; i <= count; i++) {
        if ((masters[i] in defined) && !(masters[i] in keep)) {
          keep[masters[i]] = 1
          queue[++tail] = masters[i]
        }
      }
    }
  }
  $1 == "module" {
    current = module_name($0)
    printing = current in keep
    if (current == top) sub(/^module [^ (]+/, "module " unit)
  }

  # Drop parameter overrides on lane instances, which the netlist reader rejects
  printing && /^  [^ ]+ #\($/ {
    master = $1
    dropping = 1
    next
  }
  dropping {
    if ($1 == ")") {
      print "  " master " " $2 " ("
      dropping = 0
    }
    next
  }

  printing { print }
  $1 == "endmodule" { printing = 0 }
' "$netlist" "$netlist"
