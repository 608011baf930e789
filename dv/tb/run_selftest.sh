#!/bin/sh
# Run the harness against its behavioral bridge; faulty bridges must fail
out=$1
list=$2
mkdir -p "$out/selftest"
rm -f "$out/selftest/.wrong"
sed -e 's/#.*//' "$list" | while read -r expect name args; do
  [ -n "$name" ] || continue
  tag=$(echo "$name $args" | tr ' +=' '___')
  log="$out/selftest/$tag.log"
  if "$out/tb_model" +test="$name" $args >"$log" 2>&1; then got=pass; else got=fail; fi
  if [ "$got" = "$expect" ]; then
    echo "ok    $expect $name $args: $(tail -1 "$log")"
  else
    echo "WRONG expected $expect $name $args: $(tail -1 "$log")"
    echo wrong >>"$out/selftest/.wrong"
  fi
done
if [ -f "$out/selftest/.wrong" ]; then
  echo "top-selftest: $(wc -l <"$out/selftest/.wrong") wrong"
  rm -f "$out/selftest/.wrong"
  exit 1
fi
echo "top-selftest: all as expected"
