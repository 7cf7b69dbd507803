# =============================================================================
# coverage_report.awk : line, branch and cover-point summary of merged data
# =============================================================================

function fail(msg) {
  print "COVERAGE FAIL: " msg
  bad = 1
}

function pct(hit, all) {
  return all ? 100.0 * hit / all : 100.0
}

function is_arm(kind) {
  return kind ~ /^(if|else|elsif|case|cond_then|cond_else)$/
}

# Adds the point's own line and its covered lines ("12,14-16") to a line set
function add_lines(set, hitset, file, first, covered, count,    part, range, i, j, n) {
  set[file SUBSEP first] = 1
  if (count > 0) hitset[file SUBSEP first] = 1
  n = split(covered, part, ",")
  for (i = 1; i <= n; i++) {
    if (part[i] == "") continue
    if (split(part[i], range, "-") == 1) range[2] = range[1]
    if (range[1] !~ /^[0-9]+$/ || range[2] !~ /^[0-9]+$/) {
      fail("unparsed covered lines '" covered "' in " file)
      return
    }
    for (j = range[1] + 0; j <= range[2] + 0; j++) {
      set[file SUBSEP j] = 1
      if (count > 0) hitset[file SUBSEP j] = 1
    }
  }
}

function in_scope(file) {
  return file ~ /^rtl\// && file !~ /^rtl\/sva\//
}

# =============================================================================
# Exclusions and file list
# =============================================================================

BEGIN {
  # FILE:LINE | text on that line | point kinds or all | reason
  while ((status = (getline row < excl)) > 0) {
    if (row ~ /^[[:space:]]*(#|$)/) continue
    n = split(row, part, /[[:space:]]*\|[[:space:]]*/)
    split(part[1], loc, ":")
    file = loc[1]
    hint = loc[2] + 0
    text = part[2]
    kinds = part[3]
    reason = part[4]
    if (n != 4 || reason == "" || text == "" || kinds == "" || hint == 0) {
      fail("exclusion without line, text, kinds or reason: " row)
      continue
    }

    # The line nearest the hint that holds the text, so edits above it do
    # not move the exclusion onto another line.
    best = 0
    line = 0
    while ((getline src < (srcroot "/" file)) > 0) {
      line++
      if (index(src, text) && (best == 0 || (line - hint)^2 < (best - hint)^2)) best = line
    }
    close(srcroot "/" file)
    if (best == 0) {
      fail("stale exclusion, text not found: " row)
      continue
    }
    nexcl++
    excl_key[nexcl] = file SUBSEP best
    excl_kinds[nexcl] = " " kinds " "
    excl_text[nexcl] = file ":" best " [" kinds "] " reason
  }
  if (status < 0) fail("cannot read " excl)

  while ((status = (getline src < (srcroot "/rtl/wtt.f"))) > 0) {
    if (src ~ /^[[:space:]]*(#|$)/) continue
    nlisted++
    listed[nlisted] = src
  }
  if (status < 0 || nlisted == 0) fail("cannot read the RTL file list")
}

# =============================================================================
# Merged data
# =============================================================================

NR == 1 {
  if ($0 != "# SystemC::Coverage-3") fail("unexpected data header: " $0)
  next
}

{
  if ($0 !~ /^C '.*' [0-9]+$/) {
    fail("unparsed data line " NR ": " substr($0, 1, 80))
    next
  }
  rec = $0
  count = rec
  sub(/.*' /, "", count)
  sub(/^C '/, "", rec)
  sub(/' [0-9]+$/, "", rec)
  n = split(rec, field, "\001")
  delete kv
  for (i = 2; i <= n; i++) {
    split(field[i], pair, "\002")
    kv[pair[1]] = pair[2]
  }
  f = kv["f"]
  l = kv["l"]
  t = kv["t"]
  o = kv["o"]
  if (f == "" || l !~ /^[0-9]+$/ || o == "") {
    fail("data line " NR " without file, line or comment")
    next
  }

  if (t == "user") {
    name = f SUBSEP o
    if (!(name in cover)) {
      ncover++
      cover_order[ncover] = name
      cover_file[name] = f
      cover_name[name] = o
    }
    cover[name] += count
    next
  }
  if (t != "line" && t != "branch") {
    fail("unexpected point type '" t "' on data line " NR)
    next
  }
  if (!in_scope(f)) next

  if (!(f in seen_file)) {
    seen_file[f] = 1
    nfile++
    files[nfile] = f
  }
  key = f SUBSEP l SUBSEP kv["n"] SUBSEP t SUBSEP o
  if (!(key in hits)) {
    npoint++
    point_key[npoint] = key
    point_file[key] = f
    point_line[key] = l + 0
    point_kind[key] = o
    point_type[key] = t
    point_lines[key] = kv["S"]
  }
  hits[key] += count
}

# =============================================================================
# Figures
# =============================================================================

END {
  for (p = 1; p <= npoint; p++) {
    key = point_key[p]
    f = point_file[key]
    l = point_line[key]
    o = point_kind[key]
    add_lines(raw_line, raw_hit, f, l, point_lines[key], hits[key])

    excluded = 0
    for (e = 1; e <= nexcl; e++) {
      if (excl_key[e] == f SUBSEP l && (excl_kinds[e] == " all " || index(excl_kinds[e], " " o " "))) {
        excluded = 1
        excl_points[e]++
      }
    }
    if (excluded) {
      if (hits[key] > 0) fail("excluded point was reached: " f ":" l " " o)
      continue
    }

    add_lines(line_all, line_hit, f, l, point_lines[key], hits[key])
    if (is_arm(o)) {
      arm_all[f]++
      if (hits[key] > 0) arm_hit[f]++
      if (point_type[key] == "branch") {
        vbr_all++
        if (hits[key] > 0) vbr_hit++
      }
    }
    if (hits[key] == 0) printf "%s %d %s\n", f, l, o > (outdir "/missed_points.txt")
  }
  close(outdir "/missed_points.txt")

  for (k in line_all) {
    split(k, u, SUBSEP)
    lines_all[u[1]]++
    if (k in line_hit) lines_hit[u[1]]++
  }
  for (k in raw_line) {
    raw_all++
    if (k in raw_hit) raw_hits++
  }

  # The line figure before exclusions must equal the lcov export's
  while ((status = (getline row < info)) > 0) {
    if (row ~ /^SF:/) {
      info_file = substr(row, 4)
      sub("^" srcroot "/", "", info_file)
    } else if (row ~ /^DA:/ && in_scope(info_file)) {
      split(substr(row, 4), da, ",")
      info_all++
      if (da[2] + 0 > 0) info_hit++
    }
  }
  if (status < 0) fail("cannot read " info)
  if (info_all != raw_all || info_hit != raw_hits) {
    fail(sprintf("RTL lines %d/%d differ from the lcov export's %d/%d", raw_hits, raw_all, info_hit, info_all))
  }

  # ---------------------------------------------------------------------------
  # Per file, least covered first
  # ---------------------------------------------------------------------------

  printf "Coverage of rtl/ without rtl/sva/, %d of %d runs merged\n\n", merged, nruns
  printf "%-32s %15s %7s %15s %7s\n", "file", "lines", "", "branches", ""
  sorter = "sort -n | cut -c21-"
  for (i = 1; i <= nfile; i++) {
    f = files[i]
    printf "%09.4f %09.4f %-32s %7d/%-7d %6.1f%% %7d/%-7d %6.1f%%\n",
      pct(lines_hit[f], lines_all[f]), pct(arm_hit[f], arm_all[f]), f,
      lines_hit[f], lines_all[f], pct(lines_hit[f], lines_all[f]),
      arm_hit[f], arm_all[f], pct(arm_hit[f], arm_all[f]) | sorter
    total_lines += lines_all[f]
    total_lines_hit += lines_hit[f]
    total_arms += arm_all[f]
    total_arms_hit += arm_hit[f]
  }
  close(sorter)
  printf "%-32s %7d/%-7d %6.1f%% %7d/%-7d %6.1f%%\n", "TOTAL", total_lines_hit, total_lines,
    pct(total_lines_hit, total_lines), total_arms_hit, total_arms, pct(total_arms_hit, total_arms)
  if (total_lines == 0) fail("no RTL line points in the merged data")
  if (total_arms == 0) fail("no RTL branch points in the merged data")

  printf "\nListed RTL files without coverage points:"
  for (i = 1; i <= nlisted; i++) {
    if (in_scope(listed[i]) && !(listed[i] in seen_file)) printf " %s", listed[i]
  }
  printf "\nVerilator branch-type points alone (if/else and ?: arms): %d/%d, %.1f%%\n",
    vbr_hit, vbr_all, pct(vbr_hit, vbr_all)
  printf "Lines before exclusions: %d/%d, as in the lcov export\n", raw_hits, raw_all

  # ---------------------------------------------------------------------------
  # Exclusions
  # ---------------------------------------------------------------------------

  printf "\nExclusions (%d)\n", nexcl
  for (e = 1; e <= nexcl; e++) {
    printf "  %s (%d points)\n", excl_text[e], excl_points[e]
    if (excl_points[e] == 0) fail("exclusion matches no coverage point: " excl_text[e])
  }

  # ---------------------------------------------------------------------------
  # Cover points
  # ---------------------------------------------------------------------------

  printf "\nTest plan cover points\n"
  for (i = 1; i <= ncover; i++) {
    name = cover_order[i]
    if (cover_file[name] !~ /^dv\/coverage\//) continue
    nplan++
    if (cover[name] > 0) plan_hit++
    printf "  %-32s %-5s %d\n", cover_name[name], (cover[name] > 0) ? "HIT" : "MISS", cover[name]
  }
  if (nplan == 0) fail("no test plan cover points in the merged data")
  printf "  %d of %d hit\n", plan_hit, nplan

  printf "\nChecker cover points\n"
  for (i = 1; i <= ncover; i++) {
    name = cover_order[i]
    if (cover_file[name] ~ /^dv\/coverage\//) continue
    printf "  %-32s %-5s %d  %s\n", cover_name[name], (cover[name] > 0) ? "HIT" : "MISS",
      cover[name], cover_file[name]
  }

  line_pct = pct(total_lines_hit, total_lines)
  arm_pct = pct(total_arms_hit, total_arms)
  printf "\nPoints never reached: %s/missed_points.txt\n", outdir
  printf "TOTAL lines %.1f%%, branches %.1f%%, target %d%%, test plan cover points hit %d of %d\n",
    line_pct, arm_pct, target, plan_hit, nplan
  if (line_pct < target) fail(sprintf("line coverage %.1f%% below %d%%", line_pct, target))
  if (arm_pct < target) fail(sprintf("branch coverage %.1f%% below %d%%", arm_pct, target))
  exit bad
}
