BEGIN {
    FS = "[:,]"
}

# Testbench files and the macro models are left out.
$1 == "SF" {
    design = ($2 ~ /(^|\/)rtl\// && $2 !~ /\/macros\//)
}

design && $1 == "DA" {
    key = FILENAME ":" current ":" $2
    found[key] = 1
    if ($3 > 0) {
        hit[key] = 1
    }
}

design && $1 == "BRF" {
    branches += $2
}

design && $1 == "BRH" {
    branches_hit += $2
}

$1 == "SF" {
    current = $2
}

END {
    for (key in found) {
        lines++
    }
    for (key in hit) {
        lines_hit++
    }
    if (lines == 0 || branches == 0) {
        print "coverage: no design lines or branches in the data"
        exit 1
    }
    line_percent = 100 * lines_hit / lines
    branch_percent = 100 * branches_hit / branches
    printf "coverage: lines %.1f%% (%d/%d), branches %.1f%% (%d/%d)\n", \
        line_percent, lines_hit, lines, branch_percent, branches_hit, branches
    if (line_percent < min || branch_percent < min) {
        printf "coverage: below %d%%\n", min
        exit 1
    }
}
