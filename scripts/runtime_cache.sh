#!/usr/bin/env bash
# Shared Verilator runtime objects
set -euo pipefail

# Compile the model's own files as asked, and every file without a cache folder
cache=${VERILATOR_RUNTIME_CACHE:-}
source=${*: -1}
case "$source" in
  */include/verilated*.cpp) ;;
  *) exec "$@" ;;
esac
if [ -z "$cache" ]; then exec "$@"; fi

# Find the object file and key the runtime object on every other argument
output=""
key_words=()
previous=""
for word in "$@"; do
  if [ "$previous" = -o ]; then
    output=$word
  elif [ "$word" != -o ]; then
    key_words+=("$word")
  fi
  previous=$word
done
if [ -z "$output" ]; then exec "$@"; fi
key=$({ printf '%s\n' "${key_words[@]}"; cat "$source"; } | sha1sum | cut -c1-16)
object=$cache/$(basename "$output" .o)-$key.o

# Compile each runtime object once per cache and copy it into later builds.
# A build that needs an object another build is compiling waits for it,
# rather than compiling it a second time.
mkdir -p "$cache"
exec 9> "$object.lock"
flock 9
if [ ! -s "$object" ]; then
  "$@"
  cp "$output" "$object.part"
  mv "$object.part" "$object"
else
  cp "$object" "$output"
fi
