#!/usr/bin/env bash
# the four targets of make test: the trace figures and the directed latency figures
set -u
logs=$(make --no-print-directory -s directed-latency-logs)
make --no-print-directory top_trace-summary TOP_TRACE_LATENCY_LOGS="$logs"
