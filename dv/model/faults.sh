#!/usr/bin/env bash
# Deliberate faults of the commit model
set -u

out=../../build/model/faults
model=staging_commit
mkdir -p "$out"
pass=0
fail=0

while IFS=$'\t' read -r name old new expected; do
  case "$name" in ''|'#'*) continue ;; esac
  old=$(printf '%b' "$old")
  new=$(printf '%b' "$new")
  copy="$out/$name.m"
  echo "fault: $name"

  # Apply the fault to a copy, which must hold the old text exactly once
  count=$(OLD="$old" perl -0777 -ne '$n = () = /\Q$ENV{OLD}\E/g; print $n' "$model.m")
  if [ "$count" != 1 ]; then
    echo "  FAIL: old text found $count times"
    fail=$((fail + 1))
    continue
  fi
  OLD="$old" NEW="$new" perl -0777 -pe 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$model.m" > "$copy"

  # Build and run the copy, which must stop with the expected error
  rumur --deadlock-detection stuck "$copy" --output "$out/$name.c" > "$out/$name.gen.log" 2>&1 &&
    cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1
  if [ $? -ne 0 ]; then
    echo "  FAIL: copy does not build"
    fail=$((fail + 1))
    continue
  fi
  timeout 300 "$out/$name" > "$out/$name.log" 2>&1
  if grep -q "No error found" "$out/$name.log"; then
    echo "  FAIL: no error found"
    fail=$((fail + 1))
  elif grep -qF -- "$expected" "$out/$name.log"; then
    echo "  caught: $expected"
    pass=$((pass + 1))
  else
    echo "  FAIL: stopped with another error:"
    grep -iE "assertion failed|invariant .* failed|deadlock" "$out/$name.log" | head -2 | sed 's/^/    /'
    fail=$((fail + 1))
  fi
done < faults.tsv

echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
