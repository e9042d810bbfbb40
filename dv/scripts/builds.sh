# sourced by lint.sh and elab.sh

BUILDS_FILE=${BUILDS_FILE:-rtl/builds.txt}
PROOF_BUILDS_FILE=${PROOF_BUILDS_FILE:-rtl/proof_builds.txt}

# print "top list..." for every build of a file, the build list by default
read_builds() {
  local file=${1:-$BUILDS_FILE}
  [[ -f $file ]] || { echo "missing $file" >&2; return 1; }
  sed -e 's/#.*//' -e 's/[[:space:]]\+/ /g' -e 's/^ //' -e 's/ $//' "$file" | grep -v '^$' || true
}

# print the source files of one .f, nested lists included
expand_filelist() {
  local list=$1 line
  [[ -f $list ]] || { echo "missing file list $list" >&2; return 1; }
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    read -r line <<<"$line" || true
    case $line in
      "") ;;
      "-f "*) expand_filelist "${line#-f }" || return 1 ;;
      [-+]*) ;;
      *)
        [[ -f $line ]] || { echo "missing source $line (listed in $list)" >&2; return 1; }
        echo "$line"
        ;;
    esac
  done <"$list"
}

# print the deduplicated sources of a build's lists, in order
build_sources() {
  local list
  for list in "$@"; do
    expand_filelist "$list" || return 1
  done | awk '!seen[$0]++'
}

# a build line may set parameters of its top (NAME=VALUE) ahead of its file lists
build_params() {
  local word
  for word in "$@"; do
    [[ $word == *=* ]] && echo "$word"
  done
  return 0
}

build_lists() {
  local word
  for word in "$@"; do
    [[ $word == *=* ]] || echo "$word"
  done
  return 0
}

# the name of a build's logs: its top, and its parameters if it sets any
build_name() {
  local top=$1 name word
  shift
  name=$top
  for word in $(build_params "$@"); do
    name+="_${word/=/}"
  done
  echo "$name"
}
