#include <stdio.h>
#include <string.h>

#include "../bnq_model_int.h"

static int checks, failures;

static void check(const char *name, long long got, long long want) {
  checks++;
  if (got != want) {
    failures++;
    printf("FAIL %s: got %lld, want %lld\n", name, got, want);
  }
}

/* ROUNDING AND LIMITS */
static void test_rnd_sat(void) {
  int n = 0;
  check("rnd(5,1)", bnq_rnd(5, 1), 3);
  check("rnd(-5,1)", bnq_rnd(-5, 1), -2);
  check("rnd(7,0)", bnq_rnd(7, 0), 7);
  check("rnd(-3,2)", bnq_rnd(-3, 2), -1);
  check("rnd(-2,2)", bnq_rnd(-2, 2), 0);
  check("sat10(600)", bnq_sat(600, 10, &n), 511);
  check("sat10(-600)", bnq_sat(-600, 10, &n), -512);
  check("sat10(100)", bnq_sat(100, 10, &n), 100);
  check("sat count", n, 2);
}

/* SINE TABLE */
static void test_trig(void) {
  bnq_trig_init();
  check("COS[0]", bnq_cos[0], 2047);
  check("SIN[0]", bnq_sin[0], 0);
  check("COS[128]", bnq_cos[128], 1447);
  check("SIN[128]", bnq_sin[128], 1447);
  check("COS[256]", bnq_cos[256], 0);
  check("SIN[256]", bnq_sin[256], 2047);
  check("COS[512]", bnq_cos[512], -2047);
  check("SIN[768]", bnq_sin[768], -2047);
  check("SIN[1]", bnq_sin[1], 13);
  int wr, wi;
  bnq_rot(100, 0, 256, &wr, &wi);
  check("rot quarter re", wr, 0);
  check("rot quarter im", wi, 100);
  bnq_derot(100, 0, 256, &wr, &wi);
  check("derot quarter im", wi, -100);
}

/* CORDIC */
static void test_angle(void) {
  check("angle(100,0)", bnq_angle(100, 0), 65533);
  check("angle(-100,0)", bnq_angle(-100, 0), 32765);
  check("angle(0,100)", bnq_angle(0, 100), 16397);
}

/* DECISIONS */
static void test_slice(void) {
  check("qpsk 300", bnq_slice(300, 7, 0), 128);
  check("qpsk -5", bnq_slice(-5, 7, 0), -128);
  check("qpsk 0", bnq_slice(0, 7, 0), 128);
  check("16qam 300", bnq_slice(300, 7, 1), 384);
  check("16qam 1000", bnq_slice(1000, 7, 1), 384);
  check("16qam -300", bnq_slice(-300, 7, 1), -384);
  check("64qam 1000", bnq_slice(1000, 7, 2), 896);
  check("64qam -1000", bnq_slice(-1000, 7, 2), -896);
  check("64qam -2000", bnq_slice(-2000, 7, 2), -896);
}

/* COST RULE */
static int shape0(int win, int nl, int h1, int h2, int h3) { return win | nl << 4 | h1 << 8 | h2 << 16 | h3 << 24; }

static void test_cost(void) {
  check("cost W3 H8", bnq_ref_mlp_cost(shape0(3, 1, 8, 0, 0)), 128);
  check("cost W3 H12 H15", bnq_ref_mlp_cost(shape0(3, 2, 12, 15, 0)), 400);
  check("cost W9 3x32", bnq_ref_mlp_cost(shape0(9, 3, 32, 32, 32)), 3328);
  check("cost W5 H5", bnq_ref_mlp_cost(shape0(5, 1, 5, 0, 0)), 16 * (5 * 2 + 2));
}

/* ONE MIMO SYMBOL */
static void test_mimo(void) {
  int taps[4][15][2], regr[15][2][2], y[2][2];
  memset(taps, 0, sizeof(taps));
  memset(regr, 0, sizeof(regr));
  taps[0][7][0] = 1024;
  taps[3][7][0] = 1024;
  taps[1][6][0] = 512;
  taps[1][6][1] = 256;
  taps[0][0][0] = 1000;
  regr[7][0][0] = 100;
  regr[7][0][1] = -50;
  regr[7][1][0] = 3;
  regr[7][1][1] = 4;
  regr[6][1][0] = 10;
  regr[6][1][1] = 20;
  regr[0][0][0] = 100;
  regr[0][0][1] = 100;
  int n = bnq_ref_mimo_symbol(&taps[0][0][0], 3, &regr[0][0][0], &y[0][0]);
  check("mimo XI", y[0][0], 100);
  check("mimo XQ", y[0][1], -37);
  check("mimo YI", y[1][0], 3);
  check("mimo YQ", y[1][1], 4);
  check("mimo clipped", n, 0);

  memset(taps, 0, sizeof(taps));
  memset(regr, 0, sizeof(regr));
  taps[0][7][0] = 2047;
  taps[1][7][0] = 2047;
  taps[0][6][0] = 2047;
  regr[7][0][0] = 511;
  regr[7][1][0] = 511;
  regr[6][0][0] = 511;
  n = bnq_ref_mimo_symbol(&taps[0][0][0], 15, &regr[0][0][0], &y[0][0]);
  check("mimo sat XI", y[0][0], 2047);
  check("mimo sat count", n, 1);
}

/* TINY MLP */
static void put_byte(int *bank, int word, int lane, int byte, int value) {
  unsigned v = (unsigned)bank[word * 8 + lane];
  v &= ~(0xFFu << (8 * byte));
  v |= ((unsigned)value & 0xFFu) << (8 * byte);
  bank[word * 8 + lane] = (int)v;
}

static void test_mlp(void) {
  int bank[512], win[12], corr[4], si, sh, so;
  memset(bank, 0, sizeof(bank));
  memset(win, 0, sizeof(win));
  put_byte(bank, 0, 4, 0, 3);   /* tile 1: input 4 to neuron 0 */
  put_byte(bank, 0, 5, 0, -2);  /* tile 1: input 4 to neuron 1 */
  put_byte(bank, 1, 4, 0, 2);   /* tile 3: hidden 0 to output 0 */
  put_byte(bank, 1, 5, 0, -1);  /* hidden 0 to output 1 */
  put_byte(bank, 1, 6, 1, 100); /* hidden 1 to output 2 */
  bank[48 * 8 + 0] = 5;
  bank[60 * 8 + 0] = 1000;
  bank[60 * 8 + 1] = 0x00800000;
  bank[60 * 8 + 3] = (int)0xAB000007u;
  win[4] = 10;
  win[5] = 300;
  win[0] = -300;
  int sh1 = 0;

  bnq_ref_mlp_symbol(shape0(3, 1, 4, 0, 0), sh1, bank, win, corr, &si, &sh, &so);
  check("mlp relu out0", corr[0], 1070);
  check("mlp relu out1", corr[1], -2048);
  check("mlp relu out2", corr[2], 0);
  check("mlp relu out3", corr[3], 7);
  check("mlp sat in", si, 1);
  check("mlp sat hid", sh, 0);
  check("mlp sat out", so, 1);

  bnq_ref_mlp_symbol(shape0(3, 1, 4, 0, 0), 1 << 20, bank, win, corr, &si, &sh, &so);
  check("mlp htanh out2", corr[2], -2000);

  bnq_ref_mlp_symbol(shape0(3, 1, 4, 0, 0), 1, bank, win, corr, &si, &sh, &so);
  check("mlp shift out0", corr[0], 1036);
}

int main(void) {
  test_rnd_sat();
  test_trig();
  test_angle();
  test_slice();
  test_cost();
  test_mimo();
  test_mlp();
  printf("%d checks, %d failed\n", checks, failures);
  if (failures == 0 && checks == 53) {
    printf("TEST PASSED\n");
    return 0;
  }
  printf("TEST FAILED\n");
  return 1;
}
