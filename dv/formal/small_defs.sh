#!/usr/bin/env bash
# Write a copy of the shared definitions with a small tag pool and narrow data
#   small_defs.sh SOURCE DEST
set -eu
mkdir -p "$(dirname "$2")"
sed -E \
  -e 's/^(`define SMB_NQ +)129$/\13/' \
  -e 's/^(`define SMB_QID_W +)8$/\12/' \
  -e 's/^(`define SMB_NTAG +)1024$/\18/' \
  -e 's/^(`define SMB_TAG_W +)10$/\13/' \
  -e 's/^(`define SMB_TAGCNT_W +)11$/\14/' \
  -e 's/^(`define SMB_DATA_W +)512$/\116/' \
  -e 's/^(`define SMB_STRB_W +)64$/\12/' \
  "$1" >"$2"
for name in SMB_NQ SMB_QID_W SMB_NTAG SMB_TAG_W SMB_TAGCNT_W SMB_DATA_W SMB_STRB_W; do
  grep -Eq "^\`define $name +[0-9]{1,2}$" "$2" || {
    echo "small_defs: $name was not reduced" >&2
    exit 1
  }
done
echo "small_defs: wrote $2"
