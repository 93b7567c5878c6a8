#!/usr/bin/env bash
# Writes one-frame raw test pictures from ffmpeg's lavfi sources
set -euo pipefail

out_dir=${1:-build/pics}
set_name=${2:-test}
mkdir -p "$out_dir"
command -v ffmpeg >/dev/null || { echo "gen_pictures: ffmpeg not found" >&2; exit 1; }

noise="format=yuv420p10le,geq=lum='random(1)*1023':cb='random(2)*1023':cr='random(3)*1023'"

# Exactly 512 in 10 bits and 128 in 8 bits, the value every reference takes when none is available
mid="format=yuv420p10le,geq=lum=512:cb=512:cr=512"

# Smooth content around mid-level: a shallow diagonal ramp, a saddle and a diagonal ripple
ramp="format=yuv420p10le,geq=lum='448+X+Y/2':cb='512+X/4':cr='512-Y/4'"
saddle="format=yuv420p10le,geq=lum='512+X*Y/64':cb='512+X/8':cr='512-Y/8'"
ripple="format=yuv420p10le,geq=lum='512+30*sin(X/4+Y/8)':cb='512+X/8':cr='512-Y/8'"

# Sine stripes whose angle steps by pi/8 from one 4x4 block to the next in a scrambled order, so
# NxN wins most 8x8 CUs and its PUs often keep the second candidate
stripes="format=yuv420p10le,geq=lum='st(0,mod(trunc(X/4)*7+trunc(Y/4)*11+trunc(X/4)*trunc(Y/4),8)*PI/8);512+220*sin((X*cos(ld(0))+Y*sin(ld(0)))*1.7)':cb='512+2*X':cr='512-2*Y'"

# The Mandelbrot set over [-2.25, 0.75] x [-1.5, 1.5] with the escape iteration (1 to 64) scaled to
# the 10-bit range, written out with geq's own loop because ffmpeg's fractal source only gives its
# own colouring
mandel_step="st(5,ld(0)*ld(0)-ld(1)*ld(1)+ld(3));st(1,2*ld(0)*ld(1)+ld(4));st(0,ld(5));st(2,ld(2)+1)"
mandel_iter64="format=yuv420p10le,geq=lum='st(0,0);st(1,0);st(2,0);st(3,X/W*3-2.25);st(4,Y/H*3-1.5);while(lt(ld(2),64)*lt(ld(0)*ld(0)+ld(1)*ld(1),4),$mandel_step);ld(2)*1023/64':cb=512:cr=512"

# Flat 8x8 luma blocks with flat chroma over the same area, each plane from its own fixed hash of
# the block's column and row (SW and SH bring chroma positions to luma). Every value is below
# 2^52 before each mod, so the doubles of the expression evaluator stay exact.
block_hash() {
  local key="trunc(X/SW/8)+97*trunc(Y/SH/8)" prime=67108859
  echo "st(0,mod(($key)*40503+$1,$prime));st(0,mod(ld(0)*ld(0)+$1,$prime));st(0,mod(ld(0)*ld(0)+$1,$prime));trunc(ld(0)*1024/$prime)"
}
blocks="format=yuv420p10le,geq=lum='$(block_hash 12345)':cb='$(block_hash 54321)':cr='$(block_hash 98765)'"

# Sine stripes at 60 degrees with a period of 8 samples in every plane, each in its own
# coordinates. Each format gets a graph at its own depth, because the 8-bit file converted from
# the 10-bit one would round differently.
stripes60() {
  local format=$1 max=$2
  local sample="floor((0.5+0.5*sin(2*PI*(X*cos(PI/3)+Y*sin(PI/3))/8))*$max)"
  echo "format=$format,geq=lum='$sample':cb='$sample':cr='$sample'"
}

# name, size, lavfi source graph, and a graph of the 8-bit planar file where it has its own
# Every random source has a fixed seed or fixed points, so the files are the same on every run
test_pictures=(
  "testsrc2 64x64 testsrc2=size=64x64"
  "flat 64x64 color=c=0x808080:size=64x64"
  "smpte 128x64 smptehdbars=size=128x64"
  "mandel 64x128 mandelbrot=size=64x128"
  "life 208x112 life=size=208x112:mold=10:ratio=0.4:seed=7,format=gray,format=yuv444p"
  "cellauto 128x128 cellauto=size=128x128:rule=30:seed=3"
  "noise 352x288 color=size=352x288,$noise"
  "noise 64x64 color=size=64x64,$noise"
  "noise 128x128 color=size=128x128,$noise"
  "noise 256x128 color=size=256x128,$noise"
  "noise 200x120 color=size=200x120,$noise"
  "gradients 1280x720 gradients=size=1280x720:x0=100:y0=50:x1=1200:y1=700:c0=0x1040c0:c1=0xf0a020:c2=0x30e060:nb_colors=3:speed=0,noise=alls=12:allf=u:all_seed=5"
  "mid 64x64 color=size=64x64,$mid"
  "mid 200x120 color=size=200x120,$mid"
  "ramp 128x64 color=size=128x64,$ramp"
  "saddle 256x128 color=size=256x128,$saddle"
  "ripple 256x128 color=size=256x128,$ripple"
  "mandel 200x120 mandelbrot=size=200x120"
  "mandel 256x192 mandelbrot=size=256x192:start_scale=0.03"
  "stripes 256x192 color=size=256x192,$stripes"
  "mandel 1920x1080 mandelbrot=size=1920x1080"

  # Quality pictures
  "mandel_iter64 64x64 color=size=64x64,$mandel_iter64"
  "blocks 64x64 color=size=64x64,$blocks"
  "stripes60 64x64 color=size=64x64,$(stripes60 yuv420p10le 1023) color=size=64x64,$(stripes60 yuv420p 255)"
)

# Uniform 10-bit noise with a seed, for the period sweep of make perf
# geq gives every slice its own random state starting at 0, so $noise repeats itself down the
# picture once per slice. Here each row seeds its state from the seed, the plane and Y, and steps
# it four times before the first sample to spread the seed.
seeded_noise() {
  local seed=$1 plane
  local -a planes=()
  for plane in 0 1 2; do
    planes+=("if(eq(X,0),st(1,(($seed*3+$plane)*65536+Y+1)*2654435761)+random(1)+random(1)+random(1)+random(1));random(1)*1023")
  done
  echo "format=yuv420p10le,geq=lum='${planes[0]}':cb='${planes[1]}':cr='${planes[2]}'"
}

perf_pictures=(
  "noise 3840x2160 color=size=3840x2160,$noise"
  "mandel 3840x2160 mandelbrot=size=3840x2160"
)
for seed in 1 2 3 4 5 6 7 8; do
  perf_pictures+=("noise_seed$seed 256x128 color=size=256x128,$(seeded_noise $seed)")
done

if [[ $set_name == perf ]]; then
  pictures=("${perf_pictures[@]}")
else
  pictures=("${test_pictures[@]}")
fi

for entry in "${pictures[@]}"; do
  read -r name size graph graph8 <<<"$entry"

  for format in yuv420p p010le; do
    suffix=$([[ $format == p010le ]] && echo p010 || echo planar8)
    file="$out_dir/${name}_${size}_${suffix}.yuv"
    source=$graph
    [[ $format == yuv420p && -n $graph8 ]] && source=$graph8

    # geq runs after the source with a fixed slice count. It gives every slice its own random
    # state, so the noise pictures would otherwise change with the machine's core count. 9 is the
    # count that ffmpeg picks on 8 cores, where the recorded figures were measured.
    filters=()
    if [[ $source == *geq=* ]]; then
      filters=(-filter_threads 9 -vf "${source#*,}")
      source=${source%%,*}
    fi

    ffmpeg -hide_banner -loglevel error -y -f lavfi -i "$source" "${filters[@]}" \
      -frames:v 1 -f rawvideo -pix_fmt "$format" "$file"
  done
done
