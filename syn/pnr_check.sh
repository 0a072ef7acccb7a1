#!/usr/bin/env bash
# ============================================================================
# pnr_check.sh : read the layout reports of each block
# ============================================================================
# Usage: pnr_check.sh <pnr build folder> <block>...
set -uo pipefail
pnr=$1
shift
root=$(cd "$(dirname "$0")/.." && pwd)
clock_port=clk_i
status=0

# A part is a sub-module that syn/blocks.mk lays out for its unit
is_part() {
  grep -E '^PBD_BLOCKS_[a-z_]+ *=|^ +[a-z_ ]+\\?$' "$root/syn/blocks.mk" \
    | sed -e 's/^PBD_BLOCKS_[a-z_]* *=//' -e 's/\\$//' | tr ' ' '\n' | grep -qx "$1"
}

check_block() {
  local block=$1
  local home=$pnr/$block
  local reports=$home/reports/ihp-sg13g2/$block/base
  local results=$home/results/ihp-sg13g2/$block/base
  local signoff=$reports/pbd_signoff.rpt
  local drc_report=$reports/5_route_drc.rpt
  local problems=()

  # Flow status
  if [[ ! -f $home/flow.status ]]; then
    echo "pnr $block: FAILED (no flow.status, flow not run or still running)"
    return 1
  fi
  local flow_rc wall
  read -r flow_rc < "$home/flow.status"
  ((flow_rc == 0)) || problems+=("flow exit $flow_rc")

  # Wall time is the sum over the stage logs, so a resumed flow counts whole
  wall=$(cat "$home"/logs/ihp-sg13g2/"$block"/base/[1-6]_*.log 2> /dev/null | awk '
    /^Elapsed time:/ {
      time = $3
      sub(/\[.*/, "", time)
      count = split(time, part, ":")
      seconds = 0
      for (i = 1; i <= count; i++) { seconds = seconds * 60 + part[i] }
      total += seconds
    }
    END { printf "%d", total }')

  for file in "$signoff" "$drc_report" "$results/6_final.sdc" "$results/6_final.v" \
    "$results/6_final.odb" "$results/6_final.spef"; do
    if [[ ! -f $file ]]; then
      echo "pnr $block: FAILED (missing $file, flow exit $flow_rc after $wall s)"
      return 1
    fi
  done

  # Slack, cells and routing
  local -A value=()
  local corner
  for corner in slow fast; do
    local line
    line=$(grep -E "^slack $corner +setup" "$signoff")
    if [[ ! $line =~ setup\ +(-?[0-9.]+)\ +hold\ +(-?[0-9.]+)$ ]]; then
      echo "pnr $block: FAILED (no $corner corner line in $signoff)"
      return 1
    fi
    value[$corner.setup]=${BASH_REMATCH[1]}
    value[$corner.hold]=${BASH_REMATCH[2]}
    for check in setup hold; do
      if awk -v slack="${value[$corner.$check]}" 'BEGIN {exit !(slack < 0)}'; then
        problems+=("$check slack ${value[$corner.$check]} ns at $corner")
      fi
    done
  done

  local cells_line nets_line
  cells_line=$(grep -E '^cells ' "$signoff")
  nets_line=$(grep -E '^nets ' "$signoff")
  if [[ ! $cells_line =~ ^cells\ ([0-9]+)\ macros\ ([0-9]+)\ area\ ([0-9]+)\ die\ ([0-9]+)$ ]]; then
    echo "pnr $block: FAILED (no cells line in $signoff)"
    return 1
  fi
  local cells=${BASH_REMATCH[1]} macros=${BASH_REMATCH[2]} area=${BASH_REMATCH[3]} die=${BASH_REMATCH[4]}
  if [[ ! $nets_line =~ ^nets\ ([0-9]+)\ unrouted\ ([0-9]+)$ ]]; then
    echo "pnr $block: FAILED (no nets line in $signoff)"
    return 1
  fi
  local unrouted=${BASH_REMATCH[2]}
  ((unrouted == 0)) || problems+=("$unrouted unrouted nets")

  local drc
  drc=$(grep -c '^ *violation type' "$drc_report")
  ((drc == 0)) || problems+=("$drc router DRC violations")

  # Minimum and maximum delay on every port but the clock
  local ports_missing
  ports_missing=$(awk -v clock="$clock_port" '
    FNR == 1 { file++ }
    file == 1 && /^ *(input|output)/ {
      direction = $1
      if ($2 ~ /^\[/) {
        split(substr($2, 2, length($2) - 2), range, ":")
        name = $3
        sub(/;$/, "", name)
        low = range[1] < range[2] ? range[1] : range[2]
        high = range[1] < range[2] ? range[2] : range[1]
        for (bit = low; bit <= high; bit++) {
          port[name "[" bit "]"] = direction
        }
      } else {
        name = $2
        sub(/;$/, "", name)
        port[name] = direction
      }
    }
    file == 2 && /^set_(input|output)_delay/ {
      kind = ($1 == "set_input_delay") ? "input" : "output"
      bound = ($0 ~ / -min /) ? "min" : (($0 ~ / -max /) ? "max" : "")
      if (bound == "") { bound_missing++ }
      line = $0
      sub(/.*\[get_ports \{/, "", line)
      sub(/\}\].*/, "", line)
      count = split(line, names, " ")
      for (i = 1; i <= count; i++) {
        seen[kind, bound, names[i]] = 1
      }
    }
    END {
      missing = bound_missing + 0
      for (name in port) {
        if (name == clock) { continue }
        if (!seen[port[name], "min", name] || !seen[port[name], "max", name]) { missing++ }
      }
      if (length(port) == 0) { missing = -1 }
      print missing
    }' "$results/6_final.v" "$results/6_final.sdc")
  if ((ports_missing < 0)); then
    echo "pnr $block: FAILED (no ports read from $results/6_final.v)"
    return 1
  fi
  ((ports_missing == 0)) || problems+=("$ports_missing ports without both a minimum and a maximum delay")

  # The maximum bounds of a unit compose with those of the units it meets:
  # every output settles by the time that every input assumes. A part meets
  # only its unit, whose layout times the paths through it.
  if ! is_part "$block"; then
    [[ -f $root/syn/ports/$block.tcl ]] && problems+=("per-port bounds in syn/ports/$block.tcl, which only a part may have")
    local compose
    compose=$(awk '
      /^create_clock/ && / -period / {
        for (i = 1; i < NF; i++) { if ($i == "-period") { period = $(i + 1) } }
      }
      /^set_(input|output)_delay/ && / -max / {
        value = $2
        if ($1 == "set_input_delay") {
          if (inputs == "" || value < inputs) { inputs = value }
        } else {
          if (outputs == "" || value < outputs) { outputs = value }
        }
      }
      END {
        if (period == "" || inputs == "" || outputs == "") { print "unread"; exit }
        settle = period - outputs
        if (settle > inputs + 0.0005) {
          printf "outputs may settle %.3f ns after the edge, inputs assume %.3f ns\n", settle, inputs
        } else {
          print "ok"
        }
      }' "$results/6_final.sdc")
    if [[ $compose == unread ]]; then
      problems+=("no clock period or maximum port delay read from $results/6_final.sdc")
    elif [[ $compose != ok ]]; then
      problems+=("$compose")
    fi
  fi

  # Fast-corner clock arrival
  # Computed here from the final database and its extracted parasitics rather
  # than in the flow's report hook, so the figure does not depend on the hook
  # that the flow ran with.
  local clock_report=$reports/pbd_clock.rpt
  local clock_log=$home/logs/ihp-sg13g2/$block/base/pbd_clock.log
  rm -f "$clock_report"
  if [[ -z ${FLOW_HOME:-} ]]; then
    echo "pnr $block: FAILED (FLOW_HOME not set, no clock arrival)"
    return 1
  fi
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" PBD_ROOT="$root" \
    DESIGN_NAME="$block" WORK_HOME="$home" RUN_SCRIPT="$root/syn/pnr_clock.tcl" \
    RUN_LOG_NAME_STEM=pbd_clock run > /dev/null 2>&1
  local clock_rc=$?
  local clock_line=""
  [[ -f $clock_report ]] && clock_line=$(< "$clock_report")
  local number='(-?[0-9]+\.[0-9]+)'
  if ((clock_rc != 0)) ||
    [[ ! $clock_line =~ ^clock\ fast\ earliest\ $number\ latest\ $number\ insertion_fast\ $number\ pin\ (.+)$ ]]; then
    echo "pnr $block: FAILED (no fast-corner clock arrival, exit $clock_rc, see $clock_log)"
    return 1
  fi
  local earliest=${BASH_REMATCH[1]} latest=${BASH_REMATCH[2]}
  local insertion=${BASH_REMATCH[3]} earliest_pin=${BASH_REMATCH[4]}
  if awk -v arrival="$earliest" -v bound="$insertion" 'BEGIN {exit !(arrival < bound)}'; then
    problems+=("earliest fast-corner clock arrival $earliest ns at $earliest_pin, below insertion_fast $insertion ns")
  fi

  local verdict=PASS
  ((${#problems[@]} == 0)) || verdict=FAILED
  printf 'pnr %-14s %-6s cells %6d macros %d area %8d um2 die %8d um2 slow setup %7.3f hold %6.3f fast setup %7.3f hold %6.3f clock fast %5.3f to %5.3f drc %d unrouted %d wall %d s\n' \
    "$block" "$verdict" "$cells" "$macros" "$area" "$die" \
    "${value[slow.setup]}" "${value[slow.hold]}" "${value[fast.setup]}" "${value[fast.hold]}" \
    "$earliest" "$latest" "$drc" "$unrouted" "$wall"
  if [[ $verdict != PASS ]]; then
    local problem
    for problem in "${problems[@]}"; do
      echo "  $problem"
    done
    return 1
  fi
}

(($# > 0)) || {
  echo "pnr: FAILED (no block named)"
  exit 1
}
for block in "$@"; do
  check_block "$block" || status=1
done
exit $status
