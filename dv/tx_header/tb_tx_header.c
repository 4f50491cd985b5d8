/* ============================================================================
 * tb_tx_header.c : transmit register header against the specification
 * ============================================================================ */

#include <inttypes.h>
#include <stdio.h>
#include <string.h>

#include "gdc_tx_regs.h"

static int checked;
static int failed;

static void expect(const char *name, uint64_t header, uint64_t specification)
{
  checked++;
  if (header != specification) {
    failed++;
    printf("ERROR %s is 0x%" PRIX64 " in the header, 0x%" PRIX64 " in the specification\n",
           name, header, specification);
  }
}

/* A header value that the specification does not give */
static void unchecked(const char *name)
{
  failed++;
  printf("ERROR %s is in the header but not in the specification\n", name);
}

#define EXPECT(name, value) expect(#name, (uint64_t)(name), (value))
#define UNCHECKED(name) unchecked(#name)

int main(int argc, char **argv)
{
  const char *test = "";
  int index;

  for (index = 1; index < argc; index++) {
    if (strncmp(argv[index], "+test=", 6) == 0) {
      test = argv[index] + 6;
    }
  }

  /* Written by vectors.py from the specification and the header */
  (void)unchecked;
#include "expected.inc"

  printf("%d values checked, %d differ\n", checked, failed);
  if (failed || checked == 0) {
    printf("TEST FAILED %s\n", test);
    return 1;
  }
  printf("TEST PASSED %s\n", test);
  return 0;
}
