#!/usr/bin/env bash
# Object cache of the test models, called by the simulator's generated
# makefiles as OBJCACHE, in front of the compiler. An object is keyed on the
# compile command, with the tree's own path, include folders and defines
# taken out of it, and on the preprocessed source, so the runtime and every
# harness or model file that two builds share, or that a mutant leaves
# unchanged, is compiled once, also when the builds run side by side.
# usage: objcache.sh COMPILER ARG...   (OBJCACHE_DIR and OBJCACHE_ROOT set)
set -uo pipefail
cache=${OBJCACHE_DIR:-}
copy=${OBJCACHE_ROOT:-}
[ -n "$cache" ] && [ -n "$copy" ] || exec "$@"

args=("$@")
compile=0
out=""
src=""
pre=("${args[0]}")
i=1
while [ "$i" -lt "${#args[@]}" ]; do
  arg=${args[i]}
  case $arg in
    -c) compile=1 ;;
    # header precompiles, preprocessing and link steps go straight through
    -x | -E | -S) exec "$@" ;;
    -o)
      i=$((i + 1))
      out=${args[i]}
      ;;
    -MMD | -MP | -MD) ;;
    -MF | -MT | -MQ) i=$((i + 1)) ;;
    -include)
      # a precompiled header is read here as the header it was made from
      i=$((i + 1))
      header=${args[i]}
      if [ ! -e "$header" ] && [ -e "${header%.*}" ] && [ -e "$header.gch" ]; then
        header=${header%.*}
      fi
      pre+=(-include "$header")
      ;;
    *.cpp | *.cc | *.c)
      src=$arg
      pre+=("$arg")
      ;;
    *) pre+=("$arg") ;;
  esac
  i=$((i + 1))
done
[ "$compile" = 1 ] && [ -n "$src" ] || exec "$@"
[ -n "$out" ] || out=$(basename "${src%.*}").o

# include folders and defines act through the preprocessed source alone
key=$({
  printf '%s\n' "${args[@]}" | sed "s|$copy/|@/|g; s|$copy\$|@|; /^-o$/,+1d; /^-M[FTQ]$/,+1d; /^-[ID]./d"
  "${pre[@]}" -E -P || echo "preprocessing failed $$"
} 2>/dev/null | sha256sum | cut -c1-40)

mkdir -p "$cache"
if [ -f "$cache/$key.o" ]; then
  cp "$cache/$key.o" "$out"
  exit 0
fi

# a build that needs an object another build is compiling waits for it, so
# copies that are built side by side compile each shared file once
exec 9>"$cache/$key.lock"
flock 9
if [ -f "$cache/$key.o" ]; then
  cp "$cache/$key.o" "$out"
  exit 0
fi
"$@" || exit
cp "$out" "$cache/$key.o.$$" && mv -f "$cache/$key.o.$$" "$cache/$key.o"
exit 0
