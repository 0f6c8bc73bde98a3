#!/bin/sh
# print the failing property and the rules of a counterexample
awk '/error trace for/{p=1} /failed|^Rule|Assertion|read of undefined|deadlock|liveness/{ if (p) print }' "$1"
