/* Tap set search */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#define ROWS_MAX 8
#define MARKS_MAX 12
#define SCOPE_MAX 127

typedef unsigned __int128 mask_t;

struct row {
  int length;
  int left;   /* index of the last mark placed from the left */
  int right;  /* index of the first mark placed from the right */
  int mark[MARKS_MAX];
  mask_t forward;  /* bit a for every placed mark a */
  mask_t reverse;  /* bit (SCOPE_MAX - a) for every placed mark a */
};

static int rows;
static int marks;
static int scope;
static int slack;
static int list_all;
static int stop;
static int started;
static struct row row[ROWS_MAX];
static unsigned long long nodes;
static unsigned long long sets;
static clock_t start;
static double reported;

static mask_t bit(int position) { return (mask_t)1 << position; }

static int count(mask_t value) {
  return __builtin_popcountll((unsigned long long)value) +
         __builtin_popcountll((unsigned long long)(value >> 64));
}

static double elapsed(void) { return (double)(clock() - start) / CLOCKS_PER_SEC; }

static void print_set(const char *label) {
  printf("%s", label);
  for (int index = 0; index < rows; index++) {
    printf("%s", index ? " |" : "");
    for (int position = 0; position < marks; position++)
      printf(" %d", row[index].mark[position]);
  }
  printf("\n");
  fflush(stdout);
}

static void report(int value, int missing) {
  printf("progress: %.0f s cpu, %llu nodes, top row", elapsed(), nodes);
  for (int position = 0; position < marks; position++) {
    struct row *first = &row[0];
    int placed = position <= first->left || position >= first->right;
    printf(placed ? " %d" : " .", first->mark[position]);
  }
  printf(", frontier %d, %d missing\n", value, missing);
  fflush(stdout);
}

/* Check that every open row can still place its inner marks below the frontier */
static int rows_fit(int value) {
  for (int index = 0; index < started; index++) {
    struct row *open = &row[index];
    int inner = open->right - open->left - 1;
    if (!inner) continue;
    int low = open->mark[open->left] + 1;
    int high = open->mark[open->right] - 1;
    if (low < open->length - value) low = open->length - value;
    if (high > value) high = value;
    if (high - low + 1 < inner) return 0;
  }
  return 1;
}

static void search(mask_t used, int value, int missing);

/* Place mark x in an open row and go on when none of its differences is taken */
static void place(struct row *open, int x, int from_left, mask_t used, int value, int missing) {
  mask_t fresh = (open->reverse >> (SCOPE_MAX - x)) | (open->forward >> x);
  if (count(fresh) != open->left + 1 + marks - open->right || (fresh & used)) return;
  nodes++;

  int index = from_left ? ++open->left : --open->right;
  open->mark[index] = x;
  open->forward |= bit(x);
  open->reverse |= bit(SCOPE_MAX - x);
  search(used | fresh, value - 1, missing);
  open->forward &= ~bit(x);
  open->reverse &= ~bit(SCOPE_MAX - x);
  if (from_left)
    open->left--;
  else
    open->right++;
}

/*
 * Decide the largest undecided difference. Every mark still to be placed in an
 * open row has its differences at or below the frontier, so the frontier value
 * is either the largest new difference of one open row, the length of a new
 * row, or left out.
 */
static void search(mask_t used, int value, int missing) {
  if (stop) return;

  /* skip the differences already taken */
  while (value > 0 && (used & bit(value))) value--;

  int complete = started == rows;
  for (int index = 0; index < started && complete; index++)
    complete = row[index].right == row[index].left + 1;
  if (complete) {
    sets++;
    print_set(list_all ? "set:" : "found:");
    if (!list_all) stop = 1;
    return;
  }
  if (value == 0 || !rows_fit(value)) return;

  if ((nodes & 0xfffff) == 0 && started && elapsed() >= reported + 10.0) {
    reported = elapsed();
    report(value, missing);
  }

  /* take the frontier in one open row, from either end */
  for (int index = 0; index < started; index++) {
    struct row *open = &row[index];
    if (open->right == open->left + 1) continue;
    int low = open->mark[open->left];
    int high = open->mark[open->right];
    int x = open->length - value;
    if (x > low && x < high && x <= value) place(open, x, 1, used, value, missing);

    /* The first inner mark always comes from the left, which keeps the first gap
       below the last gap and so drops the mirror image of every row. */
    x = value;
    if (open->left > 0 && x > low && x < high && open->length - x <= value)
      place(open, x, 0, used, value, missing);
  }

  /* open a new row as long as the frontier */
  if (started < rows && value >= marks - 1) {
    struct row *open = &row[started++];
    nodes++;
    open->length = value;
    open->left = 0;
    open->right = marks - 1;
    open->mark[0] = 0;
    open->mark[marks - 1] = value;
    open->forward = bit(0) | bit(value);
    open->reverse = bit(SCOPE_MAX) | bit(SCOPE_MAX - value);
    search(used | bit(value), value - 1, missing);
    started--;
  }

  /* leave the frontier out */
  if (missing < slack) {
    nodes++;
    search(used, value - 1, missing + 1);
  }
}

int main(int argc, char **argv) {
  if (argc < 4 || argc > 5 || (argc == 5 && strcmp(argv[4], "--all"))) {
    fprintf(stderr, "usage: tap_search K J M [--all]\n");
    return 2;
  }
  rows = atoi(argv[1]);
  marks = atoi(argv[2]);
  scope = atoi(argv[3]);
  list_all = argc == 5;
  if (rows < 1 || rows > ROWS_MAX || marks < 2 || marks > MARKS_MAX || scope < 1 ||
      scope > SCOPE_MAX) {
    fprintf(stderr, "tap_search: K, J or M out of range\n");
    return 2;
  }
  int differences = rows * marks * (marks - 1) / 2;
  slack = scope - differences;
  printf("search: k=%d J=%d m=%d, %d differences in 1..%d\n", rows, marks, scope, differences,
         scope);
  fflush(stdout);

  start = clock();
  if (slack >= 0) search(0, scope, 0);

  if (list_all)
    printf("verdict: %llu sets for m <= %d\n", sets, scope);
  else if (sets)
    printf("verdict: set found for m <= %d\n", scope);
  else
    printf("verdict: no set exists for m <= %d\n", scope);
  printf("nodes: %llu\n", nodes);
  printf("cpu time: %.1f s\n", elapsed());
  return 0;
}
