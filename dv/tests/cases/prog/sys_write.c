#include "runtime.h"

#define LINE_COUNT 200
#define CONSOLE_SIZE 1024

/* CONSOLE, M MODE */
static char console[CONSOLE_SIZE];
static unsigned console_head;
static uint64_t console_bytes;

long syscall_service(long number, long arg0, long arg1, long arg2)
{
  const char *text = (const char *)arg1;

  if (number != SYS_WRITE || arg0 != 1)
    return -1;
  for (long i = 0; i < arg2; i++) {
    console[console_head] = text[i];
    console_head = (console_head + 1) % CONSOLE_SIZE;
  }
  console_bytes += (uint64_t)arg2;
  return arg2;
}

/* USER PROGRAM */
static int format_decimal(char *out, uint32_t value)
{
  char digits[10];
  int count = 0;
  int length = 0;

  do {
    digits[count++] = (char)('0' + value % 10);
    value /= 10;
  } while (value != 0);
  while (count > 0)
    out[length++] = digits[--count];
  return length;
}

static void user_main(void)
{
  char line[32];
  uint32_t seed = 0xbb67ae85;
  uint64_t written = 0;
  long failures = 0;

  for (uint32_t i = 0; i < LINE_COUNT; i++) {
    int length = format_decimal(line, i);

    line[length++] = ' ';
    length += format_decimal(line + length, xorshift32(&seed) >> 20);
    line[length++] = '\n';

    if (SYSCALL3(SYS_WRITE, 1, line, length) != length)
      failures++;
    written += (uint64_t)length;
  }
  sys_exit(failures != 0 || written == 0);
}

int main(void)
{
  enter_user(user_main, __user_stack_top);
}
