#!/bin/sh
# Stand-in simulator for the verdict check

# Print the crafted log of the test named by +TEST from the cases folder
for arg in "$@"; do
  case $arg in
    +TEST=*) test=${arg#+TEST=} ;;
    +CASES=*) cases=${arg#+CASES=} ;;
  esac
done
exec cat "$cases/verdict/$test.log"
