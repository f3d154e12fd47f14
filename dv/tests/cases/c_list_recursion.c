// Linked list (build, reverse, delete every third node, sum) and recursion (Fibonacci against
// the iterative value, Ackermann A(2, 3) = 9, Towers of Hanoi moves 2^n - 1).
#include "elm_lib.h"

struct node {
  struct node *next;
  int64_t value;
};

static struct node pool[200];

static int64_t fib_rec(int n)
{
  return n < 2 ? n : fib_rec(n - 1) + fib_rec(n - 2);
}

static int64_t ack(int64_t m, int64_t n)
{
  if (m == 0) return n + 1;
  if (n == 0) return ack(m - 1, 1);
  return ack(m - 1, ack(m, n - 1));
}

static int64_t hanoi(int n, int a, int b, int c)
{
  if (n == 0) return 0;
  return hanoi(n - 1, a, c, b) + 1 + hanoi(n - 1, c, b, a);
}

int main(void)
{
  struct node *head = 0;
  for (int i = 0; i < 200; i++) {
    pool[i].value = i * 3 + 1;
    pool[i].next = head;
    head = &pool[i];
  }
  struct node *rev = 0;
  while (head) {
    struct node *n = head->next;
    head->next = rev;
    rev = head;
    head = n;
  }
  elm_check(rev->value == 1, 1);
  int idx = 0;
  int64_t sum = 0;
  struct node **pp = &rev;
  while (*pp) {
    if (idx % 3 == 2) {
      *pp = (*pp)->next;
    } else {
      sum += (*pp)->value;
      pp = &(*pp)->next;
    }
    idx++;
  }
  int64_t expect = 0;
  for (int i = 0; i < 200; i++) {
    if (i % 3 != 2) expect += i * 3 + 1;
  }
  elm_check(sum == expect, 2);
  int64_t f0 = 0;
  int64_t f1 = 1;
  for (int i = 0; i < 18; i++) {
    int64_t t = f0 + f1;
    f0 = f1;
    f1 = t;
  }
  elm_check(fib_rec(18) == f0, 3);
  elm_check(f0 == 2584, 4);
  elm_check(ack(2, 3) == 9, 5);
  elm_check(hanoi(10, 1, 2, 3) == 1023, 6);
  return 0;
}
