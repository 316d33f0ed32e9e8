#!/usr/bin/env bash
# usage: tools/sim.sh WORKDIR SEED TOP [-f LIST] [-GNAME=VALUE] [+PLUSARG]...
set -euo pipefail

work=$1
seed=$2
top=$3
shift 3

mkdir -p "$work/cache"
exec poppy sim --top "$top" --seed "$seed" --threads 1 --build-threads 1 \
  --cache "$work/cache" "$@"
