#include "cbd_channel.h"
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAXL 1024
static char *lines[MAXL];
static int nl;

static void add_line(const char *s) {
  if (nl < MAXL && (lines[nl] = malloc(strlen(s) + 1))) strcpy(lines[nl++], s);
}
static int die(const char *m, const char *a) {
  fprintf(stderr, "cbd_chan: %s%s\n", m, a ? a : "");
  return 2;
}

int main(int argc, char **argv) {
  char seed[256] = "cbd_chan", buf[1024], kw[32], a[16][64], *p;
  const char *out = NULL, *truth = NULL;
  double sigma = 0, f[16];
  long long N = -1, last = 0;
  int bin = 0, h = -1, sig_set = 0, seed_set = 0;
  FILE *fo = stdout, *ft;
  for (int i = 1; i < argc; i++) {
    const char *o = argv[i], *v = i + 1 < argc ? argv[i + 1] : NULL;
    if (!strcmp(o, "-b")) { bin = 1; continue; }
    if (!v) return die("missing value for ", o);
    i++;
    if (!strcmp(o, "-f")) {
      FILE *fs = fopen(v, "r");
      if (!fs) return die("cannot open ", v);
      while (fgets(buf, sizeof buf, fs)) add_line(buf);
      fclose(fs);
    } else if (!strcmp(o, "-e")) add_line(v);
    else if (!strcmp(o, "-s")) snprintf(seed, sizeof seed, "%s", v), seed_set = 1;
    else if (!strcmp(o, "-n")) sigma = atof(v), sig_set = 1;
    else if (!strcmp(o, "-N")) N = atoll(v);
    else if (!strcmp(o, "-o")) out = v;
    else if (!strcmp(o, "-t")) truth = v;
    else return die("unknown option ", o);
  }
  for (int pass = 0; pass < 2; pass++) { /* pass 0: seed/sigma/nsamples; pass 1: the rest */
    if (pass == 1 && (h = cbd_chan_new(seed, sigma)) < 0) return die("cbd_chan_new failed", NULL);
    for (int l = 0; l < nl; l++) {
      int na = 0;
      if ((p = strchr(lines[l], '#'))) *p = 0;
      if (sscanf(lines[l], "%31s", kw) != 1) continue;
      p = lines[l] + strspn(lines[l], " \t") + strlen(kw);
      for (int n; na < 16 && sscanf(p, "%63s%n", a[na], &n) == 1; p += n) f[na] = strtod(a[na], NULL), na++;
      if (pass == 0) {
        if (!strcmp(kw, "seed") && na && !seed_set) snprintf(seed, sizeof seed, "%s", a[0]);
        else if (!strcmp(kw, "sigma") && na && !sig_set) sigma = f[0];
        else if (!strcmp(kw, "nsamples") && na && N < 0) N = (long long)f[0];
        continue;
      }
      if (!strcmp(kw, "burst") && na >= 10) {
        int m = !strcmp(a[0], "bpsk") ? 0 : !strcmp(a[0], "qpsk") ? 1 : !strcmp(a[0], "oqpsk") ? 2 : atoi(a[0]);
        int uw = na > 10 ? (int)(uint32_t)strtoul(a[10], NULL, 0) : 0;
        int pil = na > 11 ? (int)strtoul(a[11], NULL, 0) : 0, b;
        b = cbd_chan_add_burst(h, m, (int)f[1], (long long)f[2], f[3], f[4], f[5], f[6], f[7], f[8],
                               (int)f[9], uw, pil, na > 12 ? (int)f[12] : -1);
        if (b < 0) return die("bad burst line: ", lines[l]);
        if (cbd_chan_burst_end(h, b) > last) last = cbd_chan_burst_end(h, b);
      } else if (!strcmp(kw, "amp") && na >= 2) {
        if (cbd_chan_set_amp(h, (int)f[0], f[1]) < 0) return die("bad amp line: ", lines[l]);
      } else if (!strcmp(kw, "step") && na >= 3) {
        if (cbd_chan_add_phase_step(h, (int)f[0], (int)f[1], f[2]) < 0) return die("bad step line: ", lines[l]);
      } else if (!strcmp(kw, "cw") && na >= 4) {
        cbd_chan_add_cw(h, f[0], f[1], (long long)f[2], (long long)f[3]);
        if ((long long)f[3] > last) last = (long long)f[3];
      } else if (strcmp(kw, "seed") && strcmp(kw, "sigma") && strcmp(kw, "nsamples"))
        return die("bad scenario line: ", lines[l]);
    }
  }
  if (N < 0) N = last + 256;
  if (truth) {
    if (!(ft = fopen(truth, "w"))) return die("cannot write ", truth);
    for (int b = 0; b < cbd_chan_num_bursts(h); b++) {
      fprintf(ft, "burst %d mode %d rate %d start %lld uw_pos %.6f amp %.6f nsym %d end %lld nbits %d bits ", b,
              cbd_chan_burst_mode(h, b), cbd_chan_burst_rate(h, b), cbd_chan_burst_start(h, b), cbd_chan_burst_uw_pos(h, b), cbd_chan_burst_amp(h, b),
              cbd_chan_burst_nsym(h, b), cbd_chan_burst_end(h, b), cbd_chan_burst_nbits(h, b));
      for (int k = 0; k < cbd_chan_burst_nbits(h, b); k++) fputc('0' + cbd_chan_burst_bit(h, b, k), ft);
      fputc('\n', ft);
    }
    fclose(ft);
  }
  if (out && !(fo = fopen(out, bin ? "wb" : "w"))) return die("cannot write ", out);
  for (long long n = 0; n < N; n++) {
    int i, q;
    cbd_chan_next(h, &i, &q);
    if (bin) {
      int16_t s[2] = {(int16_t)i, (int16_t)q};
      fwrite(s, sizeof s, 1, fo);
    } else
      fprintf(fo, "%d %d\n", i, q);
  }
  if (fo != stdout) fclose(fo);
  cbd_chan_free(h);
  return 0;
}
