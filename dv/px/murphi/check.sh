#!/bin/bash
set -u -o pipefail

model=$1
name=$2
out=$3
threads=$4
limit=$5
shift 5

mkdir -p "$out"
source_file=$out/$name.m
log=$out/$name.log

# SIZE
# Every override must replace exactly one constant line of the model.
cp "$model" "$source_file"
for setting in "$@"; do
    constant=${setting%%=*}
    value=${setting#*=}
    matches=$(grep -c "^  $constant: [^;]*;" "$source_file")
    if [ "$matches" != 1 ]; then
        echo "model $name: FAIL (constant $constant found $matches times in $model)"
        exit 1
    fi
    sed -i "s/^  $constant: [^;]*;/  $constant: $value;/" "$source_file"
done

# GENERATE AND BUILD
rumur --threads "$threads" --deadlock-detection stuttering --colour off \
    --output "$out/$name.c" "$source_file" > "$out/$name.rumur.log" 2>&1 || {
    cat "$out/$name.rumur.log"
    echo "model $name: FAIL (rumur)"
    exit 1
}
cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1 || {
    tail -20 "$out/$name.cc.log"
    echo "model $name: FAIL (compile)"
    exit 1
}

# RUN
start=$(date +%s)
timeout "$limit" "$out/$name" > "$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
states=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 | awk '{print $1}')

if [ "$status" = 124 ]; then
    echo "model $name: FAIL (not finished in $limit s)"
    exit 1
fi

# A run with EXPECT set must end on exactly that error.
if [ -n "${EXPECT:-}" ]; then
    found=$(grep -A 2 "error trace for the error" "$log" | sed -n 3p | sed 's/^[[:space:]]*//')
    if [ "$status" != 0 ] && [[ "$found" == *"$EXPECT"* ]]; then
        echo "model $name: PASS (counterexample: $EXPECT)"
        exit 0
    fi
    echo "model $name: FAIL (expected \"$EXPECT\", found \"${found:-no error}\")"
    exit 1
fi
if [ "$status" != 0 ] || ! grep -q "No error found." "$log" || [ -z "$states" ]; then
    grep -A 3 "error trace for the error" "$log" | head -n 4
    grep "not hit" "$log"
    echo "model $name: FAIL (exit $status, see $log)"
    exit 1
fi
echo "model $name: PASS ($states states, $seconds s)"
