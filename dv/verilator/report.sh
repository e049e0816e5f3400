#!/usr/bin/env bash
# Coverage report and gate
#   report.sh COVERAGE_INFO COVERAGE_DAT [EXCLUSIONS] [GOAL_PERCENT] [UNREACHABLE_BINS] [UNREACHED_COVERS]
# Lines come from the lcov file. Branches, cover points and covergroup bins come from
# the merged coverage data, where each point is counted once over all instances and benches.
# Verilator files case arms and if-else chains as line points, so a branch here
# is any point that is not a plain block.
set -eu
info=$1
dat=$2
exclusions=${3:-/dev/null}
goal=${4:-90}
unreachable=${5:-/dev/null}
unreached=${6:-/dev/null}

# Refuse an exclusion without a reason
awk '!/^[[:space:]]*(#|$)/ && NF < 3 {print FILENAME ":" FNR ": exclusion without a reason" > "/dev/stderr"; bad = 1}
  END {exit bad}' "$exclusions" || exit 1
awk '!/^[[:space:]]*(#|$)/ && NF < 2 {print FILENAME ":" FNR ": unreachable bin without a reason" > "/dev/stderr"; bad = 1}
  END {exit bad}' "$unreachable" || exit 1
awk '!/^[[:space:]]*(#|$)/ && NF < 2 {print FILENAME ":" FNR ": unreached cover point without a reason" > "/dev/stderr"; bad = 1}
  END {exit bad}' "$unreached" || exit 1

tr '\001\002' '|=' <"$dat" | awk -v goal="$goal" -v info="$info" -v exclusions="$exclusions" -v unreachable="$unreachable" -v unreached="$unreached" '
# Name the unit a file belongs to
function unit_of(path,    name) {
  name = path
  sub(/^.*\//, "", name)
  sub(/\.v$/, "", name)
  sub(/^smb_/, "", name)
  if (name ~ /^(fifo|ram_1r1w|rr_pick)$/) return "common"
  sub(/_.*/, "", name)
  return "smb_" name
}

function excluded(path, line,    k) {
  for (k = 1; k <= excl_count; k++)
    if (excl_file[k] == path && line >= excl_first[k] && line <= excl_last[k]) return 1
  return 0
}

function pct(hit, total) {
  return total ? sprintf("%5.1f%%", 100 * hit / total) : "     -"
}

function verdict(lh, lf, bh, bf) {
  return (lf && 100 * lh < goal * lf) || (bf && 100 * bh < goal * bf) ? "below" : "met"
}

function fail(message) {
  gsub(/  +/, " ", message)
  failures[++failure_count] = message
}

function read_reasons(path, reasons,    row, name, word) {
  while ((getline row < path) > 0) {
    if (row ~ /^[[:space:]]*(#|$)/) continue
    split(row, word, " ")
    name = word[1]
    sub(/^[[:space:]]*[^[:space:]]+[[:space:]]+/, "", row)
    reasons[name] = row
  }
}

BEGIN {
  # Read the exclusions
  while ((getline row < exclusions) > 0) {
    if (row ~ /^[[:space:]]*(#|$)/) continue
    split(row, word, " ")
    excl_count++
    excl_file[excl_count] = word[1]
    split(word[2], span, "-")
    excl_first[excl_count] = span[1] + 0
    excl_last[excl_count] = (span[2] == "") ? span[1] + 0 : span[2] + 0
  }

  # Read the bins that no test can reach and the cover points that none reaches
  read_reasons(unreachable, unreachable_reason)
  read_reasons(unreached, unreached_reason)

  # Count source lines from the lcov file
  while ((getline row < info) > 0) {
    if (row ~ /^SF:/) {
      file = substr(row, 4)
      continue
    }
    if (row !~ /^DA:/ || file !~ /^rtl\//) continue
    split(substr(row, 4), field, ",")
    files[file] = 1
    if (excluded(file, field[1] + 0)) {
      skipped_lines++
      continue
    }
    lines_found[file]++
    if (field[2] + 0 > 0) lines_hit[file]++
  }
}

# Merge every point over instances and benches
/^C / {
  if (index($0, "|t=covergroup|")) {
    count = $NF + 0
    name = $0
    sub(/^.*\|h=/, "", name)
    sub(/\047 [0-9]+$/, "", name)
    sub(/^__vlAnonCG_/, "", name)
    if (count > 0) bin_hit[name] = 1
    else if (!(name in bin_hit)) bin_hit[name] = 0
    next
  }
  count = $NF + 0
  key = $0
  sub(/^C \047/, "", key)
  sub(/\047 [0-9]+$/, "", key)
  n = split(key, part, "|")
  delete attr
  for (k = 1; k <= n; k++) {
    eq = index(part[k], "=")
    if (eq) attr[substr(part[k], 1, eq - 1)] = substr(part[k], eq + 1)
  }
  id = attr["f"] ":" attr["l"] ":" attr["n"] ":" attr["t"] ":" attr["o"]

  # Count every arm of an if, case or conditional operator as a branch
  if (attr["t"] != "user" && attr["o"] != "block" && attr["f"] ~ /^rtl\//) {
    if (excluded(attr["f"], attr["l"] + 0)) {
      skipped_branches[id] = 1
      next
    }
    branch_file[id] = attr["f"]
    if (count > 0) branch_hit[id] = 1
    else if (!(id in branch_hit)) branch_hit[id] = 0
  } else if (attr["t"] == "user") {
    name = attr["f"]
    sub(/^.*\//, "", name)
    sub(/\.sv$/, "", name)
    name = name "." attr["o"]
    if (count > 0) cover_hit[name] = 1
    else if (!(name in cover_hit)) cover_hit[name] = 0
  }
}

END {
  for (id in branch_hit) {
    file = branch_file[id]
    files[file] = 1
    branches_found[file]++
    branches_hit[file] += branch_hit[id]
  }

  # Report each file, in name order
  count = 0
  for (file in files) sorted[++count] = file
  for (i = 2; i <= count; i++)
    for (j = i; j > 1 && sorted[j - 1] > sorted[j]; j--) {
      tmp = sorted[j]; sorted[j] = sorted[j - 1]; sorted[j - 1] = tmp
    }
  printf "\n%-28s %15s %15s\n", "RTL file", "lines", "branches"
  for (i = 1; i <= count; i++) {
    file = sorted[i]
    lf = lines_found[file] + 0; lh = lines_hit[file] + 0
    bf = branches_found[file] + 0; bh = branches_hit[file] + 0
    if (!lf && !bf) continue
    printf "%-28s %6s %8s %6s %8s\n", file, pct(lh, lf), lh "/" lf, pct(bh, bf), bh "/" bf
    unit = unit_of(file)
    if (!(unit in unit_lf)) units[++unit_count] = unit
    unit_lf[unit] += lf; unit_lh[unit] += lh
    unit_bf[unit] += bf; unit_bh[unit] += bh
    total_lf += lf; total_lh += lh; total_bf += bf; total_bh += bh
  }

  # Report each unit against the goal
  printf "\n%-12s %15s %15s  goal %d%%\n", "Unit", "lines", "branches", goal
  units[++unit_count] = "common"
  for (i = 1; i <= unit_count; i++) {
    unit = units[i]
    if (unit == "common" && i < unit_count) continue
    if (!(unit in unit_lf)) continue
    result = verdict(unit_lh[unit], unit_lf[unit], unit_bh[unit], unit_bf[unit])
    printf "%-12s %6s %8s %6s %8s  %s\n", unit, pct(unit_lh[unit], unit_lf[unit]), unit_lh[unit] "/" unit_lf[unit],
      pct(unit_bh[unit], unit_bf[unit]), unit_bh[unit] "/" unit_bf[unit], result
    if (result != "met")
      fail("unit " unit " below the goal of " goal "%: lines " pct(unit_lh[unit], unit_lf[unit]) ", branches " \
        pct(unit_bh[unit], unit_bf[unit]))
  }
  result = verdict(total_lh, total_lf, total_bh, total_bf)
  printf "%-12s %6s %8s %6s %8s  %s\n", "total", pct(total_lh, total_lf), total_lh "/" total_lf,
    pct(total_bh, total_bf), total_bh "/" total_bf, result
  if (!total_lf || !total_bf) fail("no RTL coverage found")
  else if (result != "met") fail("total below the goal of " goal "%")
  excluded_branches = 0
  for (id in skipped_branches) excluded_branches++
  printf "excluded: %d lines, %d branches\n", skipped_lines, excluded_branches

  # List the cover points never hit
  cover_total = 0
  covers_hit = 0
  for (name in cover_hit) {
    cover_total++
    covers_hit += cover_hit[name]
  }
  printf "\ncover points: %d of %d hit\n", covers_hit, cover_total
  for (name in cover_hit) {
    if (cover_hit[name]) continue
    if (name in unreached_reason) {
      printf "  never hit, listed: %s (%s)\n", name, unreached_reason[name]
    } else {
      printf "  never hit: %s\n", name
      fail("cover point never hit: " name)
    }
  }
  if (!cover_total) fail("no cover points found")

  # A listed cover point that is hit must leave the list
  for (name in unreached_reason) {
    if (!(name in cover_hit)) fail("listed as unreached but not a cover point: " name)
    else if (cover_hit[name]) fail("listed as unreached but hit: " name)
  }

  # Report each covergroup and its missed bins
  group_count = 0
  for (name in bin_hit) {
    group = name
    sub(/\..*$/, "", group)
    if (!(group in group_total)) groups[++group_count] = group
    group_total[group]++
    group_hit[group] += bin_hit[name]
    bins_total++
    bins_hit += bin_hit[name]
  }
  for (i = 2; i <= group_count; i++)
    for (j = i; j > 1 && groups[j - 1] > groups[j]; j--) {
      tmp = groups[j]; groups[j] = groups[j - 1]; groups[j - 1] = tmp
    }
  printf "\n%-24s %8s %8s\n", "Covergroup", "hit", "bins"
  for (i = 1; i <= group_count; i++)
    printf "%-24s %8d %8d\n", groups[i], group_hit[groups[i]], group_total[groups[i]]
  printf "%-24s %8d %8d\n", "total", bins_hit, bins_total
  count = 0
  for (name in bin_hit) if (!bin_hit[name]) missed[++count] = name
  for (i = 2; i <= count; i++)
    for (j = i; j > 1 && missed[j - 1] > missed[j]; j--) {
      tmp = missed[j]; missed[j] = missed[j - 1]; missed[j - 1] = tmp
    }
  open_bins = 0
  for (i = 1; i <= count; i++) {
    if (missed[i] in unreachable_reason) {
      printf "  missed, unreachable: %s (%s)\n", missed[i], unreachable_reason[missed[i]]
    } else {
      printf "  missed: %s\n", missed[i]
      fail("covergroup bin missed: " missed[i])
      open_bins++
    }
  }
  printf "covergroup bins: %d of %d hit, %d missed, %d of them unreachable\n", bins_hit, bins_total,
    bins_total - bins_hit, bins_total - bins_hit - open_bins

  # A bin listed as unreachable must never be hit
  for (name in unreachable_reason) {
    if (!(name in bin_hit)) fail("listed as unreachable but not a bin: " name)
    else if (bin_hit[name]) fail("listed as unreachable but hit: " name)
  }
  if (!bins_total) fail("no covergroup bins found")

  # Fail on every gate missed
  if (!failure_count) {
    print "\ncoverage gate passed"
    exit 0
  }
  printf "\ncoverage gate failed:\n"
  for (i = 1; i <= failure_count; i++) printf "  %s\n", failures[i]
  exit 1
}'
