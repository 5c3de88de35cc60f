#!/bin/sh
# Run one top-level test, then re-check the SYN-ACKs it sent
# usage: dv/scripts/run_top_test.sh BINARY TEST OUTPUT_DIR PYTHON [RUN_NAME] [PLUSARG...]
# RUN_NAME names the pcap of a test run more than once; plusargs go to the binary.
binary=$1
test=$2
output=$3
python=$4
shift 4
run=$test
case "${1:-+}" in
  +*) ;;
  *)
    run=$1
    shift
    ;;
esac
mkdir -p "$output"
"$binary" +test="$test" +pcap="$output/$run.pcap" "$@" || status=1
if [ -s "$output/$run.pcap.txt" ]; then
  "$python" dv/scripts/check_synacks.py "$output/$run.pcap" || status=1
fi
exit ${status:-0}
