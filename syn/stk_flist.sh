#!/bin/sh
# ============================================================================
# stk_flist.sh
# Expands source file lists into one path a line
# ============================================================================

# stk_flist.sh [-r ROOT] LIST...
# A line "-f <list>" stands for the lines of that list, to any depth. Every
# path in a list, and every LIST given, is relative to ROOT (the current
# folder by default), and a relative path is printed with ROOT in front. A
# file named again is printed once, where it was first named, as slang and
# read_slang read it. Verilator warns of a repeated file (MODDUP), so a list
# that Verilator reads must not repeat one.
# Any other line that is not one path, a list that includes itself or a list
# that cannot be read prints nothing and exits 1, because a make $(shell)
# ignores the exit status and a partial list would pass unnoticed.

root=.
if [ "$1" = -r ]; then
  root=$2
  shift 2
fi
if [ $# -eq 0 ]; then
  echo "usage: stk_flist.sh [-r ROOT] LIST..." >&2
  exit 2
fi

exec awk -v root="$root" '
function place(path) {
  return (root == "." || path ~ /^\//) ? path : root "/" path
}

function fail(message) {
  print "stk_flist.sh: " message > "/dev/stderr"
  failed = 1
}

function expand(list,    file, line, status, words, count) {
  file = place(list)
  if (file in reading) {
    fail(file " includes itself")
    return
  }
  reading[file] = 1
  while ((status = (getline line < file)) > 0) {
    count = split(line, words)
    if (count == 0)
      continue
    if (count == 2 && words[1] == "-f")
      expand(words[2])
    else if (count == 1 && words[1] !~ /^[-+]/) {
      if (!(place(words[1]) in named)) {
        named[place(words[1])] = 1
        paths[++total] = place(words[1])
      }
    } else
      fail(file ": line not read: " line)
  }
  if (status < 0)
    fail("cannot read " file)
  close(file)
  delete reading[file]
}

BEGIN {
  for (argument = 1; argument < ARGC; argument++)
    expand(ARGV[argument])
  if (failed)
    exit 1
  for (path = 1; path <= total; path++)
    print paths[path]
}
' "$@"
