#!/bin/sh
# Run one top-level test, then re-check the SYN-ACKs it sent
# usage: dv/scripts/run_top_test.sh BINARY TEST OUTPUT_DIR PYTHON
binary=$1
test=$2
output=$3
python=$4
mkdir -p "$output"
"$binary" +test="$test" +pcap="$output/$test.pcap" || status=1
if [ -s "$output/$test.pcap.txt" ]; then
  "$python" dv/scripts/check_synacks.py "$output/$test.pcap" || status=1
fi
exit ${status:-0}
