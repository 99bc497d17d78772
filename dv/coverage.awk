BEGIN {
    FS = "[:,]"
}

# Each build names a file by its own relative path, so the path is reduced to
# its place in the tree before the builds are joined.
function canonical(path,    parts, count, part, kept, depth, result) {
    count = split(path, parts, "/")
    depth = 0
    for (part = 1; part <= count; part++) {
        if (parts[part] == "" || parts[part] == ".") {
            continue
        }
        if (parts[part] == ".." && depth > 0 && kept[depth] != "..") {
            depth--
        } else {
            kept[++depth] = parts[part]
        }
    }
    result = ""
    for (part = 1; part <= depth; part++) {
        result = result (part > 1 ? "/" : "") kept[part]
    }
    return result
}

$1 == "TN" || $1 == "end_of_record" || $1 == "LF" || $1 == "LH" {
    next
}

# Testbench files and the macro models are left out.
$1 == "SF" {
    current = canonical(substr($0, 4))
    design = (current ~ /(^|\/)rtl\// && current !~ /\/macros\//)
    next
}

$1 == "DA" && NF == 3 {
    if (design) {
        key = current ":" $2
        lines_found[key] = 1
        if ($3 > 0) {
            lines_hit[key] = 1
        }
    }
    next
}

# Branch points are counted per instance, as Verilator reports them.
$1 == "BRDA" && NF == 5 {
    next
}

$1 == "BRF" && NF == 2 {
    if (design) {
        branches += $2
        file_branches[current] += $2
    }
    next
}

$1 == "BRH" && NF == 2 {
    if (design) {
        branches_covered += $2
        file_branches_covered[current] += $2
    }
    next
}

{
    printf "coverage: line %d of %s not understood: %s\n", FNR, FILENAME, $0
    unparsed++
}

END {
    if (unparsed > 0) {
        exit 1
    }
    for (key in lines_found) {
        lines++
        file = key
        sub(/:[0-9]+$/, "", file)
        file_lines[file]++
        if (key in lines_hit) {
            file_lines_covered[file]++
        }
    }
    for (key in lines_hit) {
        lines_covered++
    }
    if (lines == 0 || branches == 0) {
        print "coverage: no design lines or branches in the data"
        exit 1
    }
    line_percent = 100 * lines_covered / lines
    branch_percent = 100 * branches_covered / branches
    printf "coverage: lines %.1f%% (%d/%d), branches %.1f%% (%d/%d)\n", \
        line_percent, lines_covered, lines, branch_percent, branches_covered, branches

    # Files below the target, for the reader. Only the totals decide.
    for (file in file_lines) {
        if (100 * file_lines_covered[file] < min * file_lines[file]) {
            printf "coverage: %s lines %.1f%% (%d/%d)\n", file, \
                100 * file_lines_covered[file] / file_lines[file], file_lines_covered[file], file_lines[file]
        }
    }
    for (file in file_branches) {
        if (100 * file_branches_covered[file] < min * file_branches[file]) {
            printf "coverage: %s branches %.1f%% (%d/%d)\n", file, \
                100 * file_branches_covered[file] / file_branches[file], file_branches_covered[file], \
                file_branches[file]
        }
    }
    if (line_percent < min || branch_percent < min) {
        printf "coverage: below %d%%\n", min
        exit 1
    }
}
